// Buffer memory, back end, register bus masters and power controller
#pragma once

#include <deque>
#include <map>
#include <set>

#include "host_axi.h"

namespace tb {

// Buffer AXI4 slave
class BufAxi {
 public:
  Vtn_top* top;
  SparseMem mem;
  unsigned lat_min = 2, lat_max = 40;
  double bp = 0.0;
  bool hold_write = false;  // AWREADY and WREADY low while set
  // Peer freedoms, each off by default
  Stall ar_stall, aw_stall, w_stall, r_stall, b_stall;
  bool aw_waits_b = false;          // AWREADY low while any write has not had its B taken
  bool aw_waits_w = false;          // AWREADY low until WVALID is high
  bool reads_wait_writes = false;   // R of a read held while a write taken before it is open
  bool writes_wait_reads = false;   // AWREADY and WREADY low while any read is open
  bool newest_first = false;        // R and B serve the ID whose burst was taken last
  // B held until a later AW is taken, or for b_batch_wait cycles past due
  bool b_waits_aw = false;
  unsigned b_batch_wait = 500;
  std::function<bool(uint64_t addr, bool write)> inject_err;
  // An error response taken: the first R beat of a failed read, or its B
  std::function<void(uint64_t addr, bool write)> on_err;
  uint64_t reads = 0, writes = 0;

  explicit BufAxi(Vtn_top* t) : top(t) {}

  bool idle() const { return rq_.empty() && awq_.empty() && bq_.empty() && wq_.empty() && !r_valid_ && !b_valid_; }
  void reset() {
    rq_.clear();
    awq_.clear();
    wq_.clear();
    bq_.clear();
    open_writes_.clear();
    r_valid_ = b_valid_ = false;
    ar_hold_.reset();
    aw_hold_.reset();
    w_hold_.reset();
    ready_ar_ = ready_aw_ = ready_w_ = false;
  }

  void pre_edge(uint64_t now) {
    Vtn_top* t = top;
    ar_hold_.step(t->m_buf_arvalid_o, ready_ar_,
                  std::make_tuple((uint64_t)t->m_buf_arid_o, (uint64_t)t->m_buf_araddr_o, (uint64_t)t->m_buf_arlen_o,
                                  (uint64_t)t->m_buf_arsize_o, (uint64_t)t->m_buf_arburst_o));
    aw_hold_.step(t->m_buf_awvalid_o, ready_aw_,
                  std::make_tuple((uint64_t)t->m_buf_awid_o, (uint64_t)t->m_buf_awaddr_o, (uint64_t)t->m_buf_awlen_o,
                                  (uint64_t)t->m_buf_awsize_o, (uint64_t)t->m_buf_awburst_o));
    Beat wd = beat_of(t->m_buf_wdata_o);
    w_hold_.step(t->m_buf_wvalid_o, ready_w_,
                 std::make_tuple(wd, (uint64_t)t->m_buf_wstrb_o, (uint64_t)t->m_buf_wlast_o));

    if (t->m_buf_arvalid_o && ready_ar_) {
      Burst b{(unsigned)t->m_buf_arid_o, t->m_buf_araddr_o, (unsigned)t->m_buf_arlen_o, now + urand(lat_min, lat_max)};
      b.taken = now;
      b.aw_seq = aw_count_;
      check_burst("AR", b, t->m_buf_arsize_o, t->m_buf_arburst_o);
      b.err = inject_err && inject_err(b.addr, false);
      auto& q = rq_[b.id];
      if (!q.empty() && q.back().due > b.due) b.due = q.back().due;
      q.push_back(b);
      reads++;
    }
    if (r_valid_ && t->m_buf_rready_o) {
      auto& q = rq_[r_id_];
      if (q.front().err && q.front().beat == 0 && on_err) on_err(q.front().addr, false);
      if (++q.front().beat > q.front().len) {
        q.pop_front();
        if (q.empty()) rq_.erase(r_id_);
      }
      r_valid_ = false;
    }
    if (t->m_buf_awvalid_o && ready_aw_) {
      Burst b{(unsigned)t->m_buf_awid_o, t->m_buf_awaddr_o, (unsigned)t->m_buf_awlen_o, 0};
      b.taken = now;
      b.aw_seq = ++aw_count_;
      open_writes_.insert(b.aw_seq);
      check_burst("AW", b, t->m_buf_awsize_o, t->m_buf_awburst_o);
      b.err = inject_err && inject_err(b.addr, true);
      awq_.push_back(b);
      writes++;
    }
    if (t->m_buf_wvalid_o && ready_w_) wq_.push_back({wd, (uint32_t)t->m_buf_wstrb_o, (bool)t->m_buf_wlast_o});
    while (!awq_.empty() && !wq_.empty()) {
      Burst& b = awq_.front();
      WBeat w = wq_.front();
      wq_.pop_front();
      uint64_t a = b.addr + 32ull * b.beat;
      for (int i = 0; i < 32; i++)
        if ((w.strb >> i) & 1) mem.set(a + i, w.data[i]);
      bool last = b.beat == b.len;
      TB_CHECK(w.last == last, "buffer WLAST %d on beat %u of %u", w.last, b.beat + 1, b.len + 1);
      b.beat++;
      if (last) {
        b.due = now + urand(lat_min, lat_max);
        auto& q = bq_[b.id];
        if (!q.empty() && q.back().due > b.due) b.due = q.back().due;
        q.push_back(b);
        awq_.pop_front();
      }
    }
    if (b_valid_ && t->m_buf_bready_o) {
      auto& q = bq_[b_id_];
      if (q.front().err && on_err) on_err(q.front().addr, true);
      open_writes_.erase(q.front().aw_seq);
      q.pop_front();
      if (q.empty()) bq_.erase(b_id_);
      b_valid_ = false;
    }
  }

  void post_edge(uint64_t now) {
    Vtn_top* t = top;
    ready_ar_ = !chance(bp);
    ready_aw_ = !chance(bp) && !hold_write;
    ready_w_ = !chance(bp) && !hold_write;
    bool writes_open = !awq_.empty() || !bq_.empty() || b_valid_;
    bool reads_open = !rq_.empty() || r_valid_;
    if (ar_stall.step()) ready_ar_ = false;
    if (aw_stall.step()) ready_aw_ = false;
    if (w_stall.step()) ready_w_ = false;
    if (aw_waits_b && writes_open) ready_aw_ = false;
    if (aw_waits_w && !t->m_buf_wvalid_o) ready_aw_ = false;
    if (writes_wait_reads && reads_open) ready_aw_ = ready_w_ = false;
    t->m_buf_arready_i = ready_ar_;
    t->m_buf_awready_i = ready_aw_;
    t->m_buf_wready_i = ready_w_;

    if (!r_valid_ && !chance(bp) && !r_stall.step()) {
      // With reads_wait_writes, aw_count holds a read back until every write
      // with aw_seq up to the read's own is answered
      uint64_t oldest = open_writes_.empty() ? UINT64_MAX : *open_writes_.begin();
      auto id = pick(rq_, now, newest_first, 0, 0, reads_wait_writes ? oldest : 0);
      if (id >= 0) {
        Burst& b = rq_[id].front();
        mem.read(b.addr + 32ull * b.beat, r_beat_.data(), 32);
        r_id_ = id;
        r_last_ = b.beat == b.len;
        r_resp_ = b.err ? 2 : 0;
        r_valid_ = true;
      }
    }
    t->m_buf_rvalid_i = r_valid_;
    if (r_valid_) {
      beat_to(t->m_buf_rdata_i, r_beat_);
      t->m_buf_rid_i = r_id_;
      t->m_buf_rlast_i = r_last_;
      t->m_buf_rresp_i = r_resp_;
    }

    if (!b_valid_ && !chance(bp) && !b_stall.step()) {
      auto id = pick(bq_, now, newest_first, b_waits_aw ? aw_count_ : 0, b_batch_wait);
      if (id >= 0) {
        b_id_ = id;
        b_resp_ = bq_[id].front().err ? 2 : 0;
        b_valid_ = true;
      }
    }
    t->m_buf_bvalid_i = b_valid_;
    t->m_buf_bid_i = b_id_;
    t->m_buf_bresp_i = b_valid_ ? b_resp_ : 0;
  }

 private:
  struct Burst {
    unsigned id;
    uint64_t addr;
    unsigned len;
    uint64_t due;
    unsigned beat = 0;
    bool err = false;
    uint64_t taken = 0, aw_seq = 0;
  };
  struct WBeat {
    Beat data;
    uint32_t strb;
    bool last;
  };

  void check_burst(const char* ch, const Burst& b, unsigned size, unsigned burst) {
    TB_CHECK((b.addr & 31) == 0, "buffer %s address %llx not 32-byte aligned", ch, (unsigned long long)b.addr);
    TB_CHECK(b.len <= 15, "buffer %s len %u", ch, b.len);
    TB_CHECK(size == 5 && burst == 1, "buffer %s size %u burst %u", ch, size, burst);
    TB_CHECK((b.addr >> 12) == ((b.addr + 32ull * (b.len + 1) - 1) >> 12), "buffer %s crosses a slot at %llx", ch,
             (unsigned long long)b.addr);
  }

  // With aw_count set, a B waits for a later AW or for batch_wait cycles
  // With oldest_write set, a read waits for every write taken before it
  static int pick(std::map<unsigned, std::deque<Burst>>& m, uint64_t now, bool newest = false, uint64_t aw_count = 0,
                  unsigned batch_wait = 0, uint64_t oldest_write = 0) {
    std::vector<unsigned> ready;
    for (auto& [id, q] : m)
      if (!q.empty() && q.front().due <= now &&
          (!aw_count || aw_count > q.front().aw_seq || now >= q.front().due + batch_wait) &&
          (!oldest_write || oldest_write > q.front().aw_seq))
        ready.push_back(id);
    if (ready.empty()) return -1;
    unsigned id = ready[urand(0, ready.size() - 1)];
    if (newest)
      for (unsigned k : ready)
        if (m[k].front().taken > m[id].front().taken) id = k;
    return id;
  }

  std::map<unsigned, std::deque<Burst>> rq_, bq_;
  std::deque<Burst> awq_;
  uint64_t aw_count_ = 0;
  std::set<uint64_t> open_writes_;  // aw_seq of writes whose B is not yet taken
  std::deque<WBeat> wq_;
  bool ready_ar_ = false, ready_aw_ = false, ready_w_ = false;
  bool r_valid_ = false, r_last_ = false, b_valid_ = false;
  unsigned r_id_ = 0, r_resp_ = 0, b_id_ = 0, b_resp_ = 0;
  Beat r_beat_{};
  HoldCheck<std::tuple<uint64_t, uint64_t, uint64_t, uint64_t, uint64_t>> ar_hold_{"buffer AR"}, aw_hold_{"buffer AW"};
  HoldCheck<std::tuple<Beat, uint64_t, uint64_t>> w_hold_{"buffer W"};
};

// Namespace settings shared by the firmware model, back end and reference
struct NsCfg {
  bool active = false;
  bool blk4k = false;
  uint64_t size = 0;
  unsigned bs() const { return blk4k ? 4096 : 512; }
};

enum BeOp { BE_READ = 0, BE_WRITE = 1, BE_FLUSH = 2, BE_WZ = 3, BE_DSM = 4 };

struct BeDesc {
  unsigned tag, chunk, slot, op;
  bool all_ns;
  unsigned ns;
  uint64_t lba;
  unsigned nlb;
  bool fua;
  uint64_t accepted = 0, due = 0, seq = 0;
  bool cancelled = false;
  bool operator==(const BeDesc& o) const {
    return tag == o.tag && chunk == o.chunk && slot == o.slot && op == o.op && all_ns == o.all_ns && ns == o.ns &&
           lba == o.lba && nlb == o.nlb && fua == o.fua;
  }
};

// Back end with a flash image per namespace
class Backend {
 public:
  Vtn_top* top;
  BufAxi* buf;
  NsCfg* ns;
  uint64_t slot_base = 0;
  unsigned slot_count = 128;
  unsigned lat_min = 20, lat_max = 300;
  double bp = 0.0;
  bool hold_rsp = false;   // hold every response back, used to load the design
  bool hold_desc = false;  // descriptor ready low while set
  bool desc_waits_rsp = false;  // descriptor ready low while a response waits to be taken
  // Peer freedoms, each off by default
  Stall desc_stall, rsp_stall, cancel_stall;
  bool cancel_waits_rsp = false;   // cancel ready low while a response waits to be taken
  bool cancel_waits_desc = false;  // cancel ready low while a descriptor is valid
  bool newest_first = false;       // answer the descriptor taken last
  bool cancel_late = false;        // cancelled descriptors keep their own latency
  // A response held until a later descriptor is taken, or for
  // rsp_batch_wait cycles past due
  bool rsp_waits_desc = false;
  unsigned rsp_batch_wait = 1000;
  std::function<bool(const BeDesc&)> hold_if;  // answers held back while true
  bool hold_cancel = false;                    // cancel ready low while set
  std::set<std::pair<unsigned, uint64_t>> media_err;
  unsigned cancel_status = STATUS_ABORTED;  // answer of a cancelled descriptor
  // Blocks that fail with a status of their own rather than a media error
  std::map<std::pair<unsigned, uint64_t>, unsigned> block_status;
  std::function<void(const BeDesc&)> on_desc;
  std::function<void(const BeDesc&, unsigned status)> on_rsp;
  std::function<void(bool all, unsigned tag)> on_cancel;
  uint64_t descs = 0, rsps = 0, cancels = 0;

  Backend(Vtn_top* t, BufAxi* b, NsCfg* n) : top(t), buf(b), ns(n) {}

  size_t outstanding() const { return pend_.size() + (rsp_valid_ ? 1 : 0); }
  bool idle() const { return outstanding() == 0; }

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

  void reset() {
    pend_.clear();
    rsp_valid_ = false;
    desc_hold_.reset();
    cancel_hold_.reset();
    busy_slots_.clear();
    ready_desc_ = ready_cancel_ = false;
  }

  void pre_edge(uint64_t now) {
    Vtn_top* t = top;
    std::array<uint32_t, 4> raw{};
    for (int i = 0; i < 4; i++) raw[i] = t->be_desc_o[i];
    desc_hold_.step(t->be_desc_valid_o, ready_desc_, raw);
    cancel_hold_.step(t->be_cancel_valid_o, ready_cancel_, (uint32_t)t->be_cancel_o);

    if (t->be_desc_valid_o && ready_desc_) {
      BeDesc d;
      d.tag = bits(t->be_desc_o, 106, 10);
      d.chunk = bits(t->be_desc_o, 97, 9);
      d.slot = bits(t->be_desc_o, 90, 7);
      d.op = bits(t->be_desc_o, 87, 3);
      d.all_ns = bits(t->be_desc_o, 86, 1);
      d.ns = bits(t->be_desc_o, 81, 5);
      d.lba = bits(t->be_desc_o, 17, 64);
      d.nlb = bits(t->be_desc_o, 1, 16);
      d.fua = bits(t->be_desc_o, 0, 1);
      d.accepted = now;
      d.due = now + urand(lat_min, lat_max);
      d.seq = ++desc_count_;
      check(d);
      pend_.push_back(d);
      descs++;
      if (on_desc) on_desc(d);
    }
    if (t->be_cancel_valid_o && ready_cancel_) {
      bool all = (t->be_cancel_o >> 10) & 1;
      unsigned tag = t->be_cancel_o & 1023;
      for (auto& d : pend_)
        if (all || d.tag == tag) {
          d.cancelled = true;
          if (!cancel_late) d.due = std::min(d.due, now + urand(2, 30));
        }
      cancels++;
      if (on_cancel) on_cancel(all, tag);
    }
    if (rsp_valid_ && t->be_rsp_ready_o) {
      rsp_valid_ = false;
      rsps++;
      if (rsp_.op == BE_READ || rsp_.op == BE_WRITE || rsp_.op == BE_DSM) busy_slots_.erase(rsp_.slot);
      if (on_rsp) on_rsp(rsp_, rsp_status_);
    }
  }

  void post_edge(uint64_t now) {
    Vtn_top* t = top;
    ready_desc_ = !chance(bp) && !hold_desc && !(desc_waits_rsp && rsp_valid_);
    ready_cancel_ = !chance(bp) && !hold_cancel;
    if (desc_stall.step()) ready_desc_ = false;
    if (cancel_stall.step()) ready_cancel_ = false;
    if (cancel_waits_rsp && rsp_valid_) ready_cancel_ = false;
    if (cancel_waits_desc && t->be_desc_valid_o) ready_cancel_ = false;
    t->be_desc_ready_i = ready_desc_;
    t->be_cancel_ready_i = ready_cancel_;

    if (!rsp_valid_ && !hold_rsp && !chance(bp) && !rsp_stall.step()) {
      std::vector<size_t> ready;
      for (size_t i = 0; i < pend_.size(); i++)
        if (pend_[i].due <= now && !(hold_if && hold_if(pend_[i])) &&
            (!rsp_waits_desc || desc_count_ > pend_[i].seq || now >= pend_[i].due + rsp_batch_wait))
          ready.push_back(i);
      if (!ready.empty()) {
        size_t i = ready[urand(0, ready.size() - 1)];
        if (newest_first)
          for (size_t k : ready)
            if (pend_[k].seq > pend_[i].seq) i = k;
        rsp_ = pend_[i];
        pend_.erase(pend_.begin() + i);
        rsp_status_ = execute(rsp_);
        rsp_valid_ = true;
      }
    }
    t->be_rsp_valid_i = rsp_valid_;
    if (rsp_valid_) {
      t->be_rsp_i = (uint64_t)rsp_.tag << 31 | (uint64_t)rsp_.chunk << 22 | (uint64_t)rsp_.slot << 15 | rsp_status_;
    }
  }

  static constexpr unsigned STATUS_MEDIA_ERR = 1u << 14 | 2u << 8 | 0x81;
  static constexpr unsigned STATUS_ABORTED = 0x07;

 private:
  void check(const BeDesc& d) {
    TB_CHECK(d.op <= BE_DSM, "back-end op %u", d.op);
    bool data = d.op == BE_READ || d.op == BE_WRITE || d.op == BE_DSM;
    if (data) {
      TB_CHECK(d.slot < slot_count, "back-end slot %u beyond SLOT_COUNT %u", d.slot, slot_count);
      TB_CHECK(!busy_slots_.count(d.slot), "back-end slot %u given twice", d.slot);
      busy_slots_.insert(d.slot);
    } else {
      TB_CHECK(d.slot == 0, "back-end %s uses slot %u", d.op == BE_FLUSH ? "flush" : "write zeroes", d.slot);
    }
    if (d.op == BE_READ || d.op == BE_WRITE) {
      TB_CHECK(ns[d.ns].active, "back-end descriptor for inactive namespace %u", d.ns + 1);
      TB_CHECK((d.nlb + 1ull) * ns[d.ns].bs() <= 4096, "back-end chunk of %u blocks exceeds a slot", d.nlb + 1);
      TB_CHECK(d.lba + d.nlb < ns[d.ns].size, "back-end chunk beyond namespace end");
    }
  }

  // Carry out a descriptor when its response is raised
  unsigned execute(const BeDesc& d) {
    if (d.cancelled) return cancel_status;
    bool err = false;
    unsigned status = STATUS_MEDIA_ERR;
    if (d.op == BE_READ || d.op == BE_WRITE || d.op == BE_WZ) {
      for (uint64_t l = d.lba; l <= d.lba + d.nlb; l++) {
        if (media_err.count({d.ns, l})) err = true;
        auto it = block_status.find({d.ns, l});
        if (it != block_status.end()) {
          err = true;
          status = it->second;
        }
      }
    }
    uint64_t slot_addr = slot_base + 4096ull * d.slot;
    unsigned bs = ns[d.ns].bs();
    if (d.op == BE_READ) {
      for (unsigned b = 0; b <= d.nlb; b++) buf->mem.write(slot_addr + b * bs, block(d.ns, d.lba + b).data(), bs);
    } else if (d.op == BE_WRITE && !err) {
      for (unsigned b = 0; b <= d.nlb; b++) buf->mem.read(slot_addr + b * bs, block(d.ns, d.lba + b).data(), bs);
    } else if (d.op == BE_WZ && !err) {
      for (unsigned b = 0; b <= d.nlb; b++) std::fill(block(d.ns, d.lba + b).begin(), block(d.ns, d.lba + b).end(), 0);
    }
    return err ? status : 0;
  }

  std::map<std::pair<unsigned, uint64_t>, std::vector<uint8_t>> flash_;
  std::deque<BeDesc> pend_;
  uint64_t desc_count_ = 0;
  std::set<unsigned> busy_slots_;
  bool ready_desc_ = false, ready_cancel_ = false, rsp_valid_ = false;
  BeDesc rsp_{};
  unsigned rsp_status_ = 0;
  HoldCheck<std::array<uint32_t, 4>> desc_hold_{"back-end descriptor"};
  HoldCheck<uint32_t> cancel_hold_{"back-end cancel"};
};

// Register bus operation
struct RegOp {
  bool write = false;
  uint32_t addr = 0, data = 0;
  uint32_t strb = 0xf;
  bool done = false, err = false;
  uint32_t rdata = 0;
  uint64_t accepted = 0, finished = 0;
  uint64_t started = 0;  // APB setup phase, driven after the edge of this cycle
  uint64_t b_valid = 0;  // first cycle the B response was valid
  bool aw_taken = false, w_taken = false;
  // Fills in the access as it reaches the bus, once every older one is done
  std::function<void(RegOp&)> on_start;
};
using RegOpP = std::shared_ptr<RegOp>;

// AXI4-Lite master for BAR0
class AxilMaster {
 public:
  Vtn_top* top;
  double bp = 0.0;
  bool pipelined = false;  // present the next write before the last B returns
  // Peer freedoms, each off by default: AWVALID and WVALID of a write each
  // raised 0 to skew cycles after it reaches the bus, and BREADY and RREADY
  // held low in runs
  unsigned skew = 0;
  Stall b_stall, r_stall;
  std::function<void(const RegOp&)> on_write_accept;
  std::function<void(const RegOp&)> on_write_b;
  std::function<void(const RegOp&)> on_read_accept;

  explicit AxilMaster(Vtn_top* t) : top(t) {}

  // Called before any model samples the edge, so that a change timed by the
  // B response is known to the checks of that same edge
  void note_b(uint64_t now) {
    if (!top->s_axil_bvalid_o || wq_.empty() || wq_.front()->b_valid) return;
    wq_.front()->b_valid = now;
    if (on_write_b) on_write_b(*wq_.front());
  }

  RegOpP push(bool write, uint32_t addr, uint32_t data, uint32_t strb = 0xf) {
    auto op = std::make_shared<RegOp>();
    op->write = write;
    op->addr = addr;
    op->data = data;
    op->strb = strb;
    (write ? wq_ : rq_).push_back(op);
    return op;
  }
  Task<uint32_t> read(uint32_t addr) {
    auto op = push(false, addr, 0);
    co_await until([op = op.get()] { return op->done; });
    co_return op->rdata;
  }
  Task<> write(uint32_t addr, uint32_t data, uint32_t strb = 0xf) {
    auto op = push(true, addr, data, strb);
    co_await until([op = op.get()] { return op->done; });
  }
  // Posted write, for doorbells
  RegOpP post(uint32_t addr, uint32_t data) { return push(true, addr, data); }
  bool idle() const { return wq_.empty() && rq_.empty(); }
  // Ops cut off by a hard reset finish with an error
  void reset() {
    for (auto& op : wq_) op->done = op->err = true;
    for (auto& op : rq_) op->done = op->err = true;
    wq_.clear();
    rq_.clear();
    aw_next_ = w_next_ = 0;
    aw_for_ = w_for_ = nullptr;
    ar_done_ = false;
    b_hold_.reset();
    r_hold_.reset();
  }

  void pre_edge(uint64_t now) {
    Vtn_top* t = top;
    b_hold_.step(t->s_axil_bvalid_o, t->s_axil_bready_i, (uint32_t)t->s_axil_bresp_o);
    r_hold_.step(t->s_axil_rvalid_o, t->s_axil_rready_i,
                 std::make_pair((uint32_t)t->s_axil_rdata_o, (uint32_t)t->s_axil_rresp_o));
    if (t->s_axil_awvalid_i && t->s_axil_awready_o && aw_next_ < wq_.size()) wq_[aw_next_++]->aw_taken = true;
    if (t->s_axil_wvalid_i && t->s_axil_wready_o && w_next_ < wq_.size()) wq_[w_next_++]->w_taken = true;
    for (auto& op : wq_) {
      if (!op->aw_taken || !op->w_taken) break;
      if (op->accepted) continue;
      op->accepted = now;
      if (on_write_accept) on_write_accept(*op);
    }
    if (t->s_axil_bvalid_o && t->s_axil_bready_i) {
      if (wq_.empty()) {
        fail("BAR0 B with no write outstanding");
      } else {
        auto op = wq_.front();
        TB_CHECK(op->aw_taken && op->w_taken, "BAR0 B before the write was taken");
        TB_CHECK(t->s_axil_bresp_o == 0, "BAR0 write to %x answered %u", op->addr, t->s_axil_bresp_o);
        op->done = true;
        op->finished = now;
        wq_.pop_front();
        if (aw_next_) aw_next_--;
        if (w_next_) w_next_--;
      }
    } else if (t->s_axil_bvalid_o && wq_.empty()) {
      fail("BAR0 B with no write outstanding");
    }
    if (!rq_.empty()) {
      auto op = rq_.front();
      if (t->s_axil_arvalid_i && t->s_axil_arready_o) {
        ar_done_ = true;
        op->accepted = now;
        if (on_read_accept) on_read_accept(*op);
      }
      if (t->s_axil_rvalid_o && t->s_axil_rready_i) {
        TB_CHECK(ar_done_, "BAR0 R before the read was taken");
        TB_CHECK(t->s_axil_rresp_o == 0, "BAR0 read of %x answered %u", op->addr, t->s_axil_rresp_o);
        op->rdata = t->s_axil_rdata_o;
        op->done = true;
        op->finished = now;
        rq_.pop_front();
        ar_done_ = false;
      }
    } else if (t->s_axil_rvalid_o) {
      fail("BAR0 R with no read outstanding");
    }
  }

  void post_edge(uint64_t) {
    Vtn_top* t = top;
    // Without pipelining only the oldest write is on the bus
    size_t limit = pipelined ? wq_.size() : std::min<size_t>(wq_.size(), 1);
    t->s_axil_awvalid_i = aw_next_ < limit && !skewed(aw_next_, limit, aw_for_, aw_left_);
    t->s_axil_wvalid_i = w_next_ < limit && !skewed(w_next_, limit, w_for_, w_left_);
    if (aw_next_ < limit) t->s_axil_awaddr_i = wq_[aw_next_]->addr;
    if (w_next_ < limit) {
      t->s_axil_wdata_i = wq_[w_next_]->data;
      t->s_axil_wstrb_i = wq_[w_next_]->strb;
    }
    t->s_axil_bready_i = !chance(bp) && !b_stall.step();
    bool r = !rq_.empty();
    t->s_axil_arvalid_i = r && !ar_done_;
    if (r) t->s_axil_araddr_i = rq_.front()->addr;
    t->s_axil_rready_i = !chance(bp) && !r_stall.step();
  }

 private:
  // Counts down the delay of the write at index next before its valid rises
  bool skewed(size_t next, size_t limit, const RegOp*& held_for, unsigned& left) {
    if (!skew || next >= limit) return false;
    if (held_for != wq_[next].get()) {
      held_for = wq_[next].get();
      left = urand(0, skew);
    }
    if (!left) return false;
    left--;
    return true;
  }

  std::deque<RegOpP> wq_, rq_;
  size_t aw_next_ = 0, w_next_ = 0;
  const RegOp *aw_for_ = nullptr, *w_for_ = nullptr;
  unsigned aw_left_ = 0, w_left_ = 0;
  bool ar_done_ = false;
  HoldCheck<uint32_t> b_hold_{"BAR0 B"};
  HoldCheck<std::pair<uint32_t, uint32_t>> r_hold_{"BAR0 R"};
};

// APB4 master for firmware
class ApbMaster {
 public:
  Vtn_top* top;
  std::function<void(const RegOp&)> on_done;   // every access the slave answered, in bus order
  std::function<void(const RegOp&)> on_setup;  // every access as its setup phase begins
  unsigned gap_max = 0;  // idle cycles, 0 to gap_max, after each transfer
  explicit ApbMaster(Vtn_top* t) : top(t) {}

  RegOpP push(bool write, uint32_t addr, uint32_t data, uint32_t strb = 0xf) {
    auto op = std::make_shared<RegOp>();
    op->write = write;
    op->addr = addr;
    op->data = data;
    op->strb = strb;
    q_.push_back(op);
    return op;
  }
  Task<uint32_t> read(uint32_t addr) {
    auto op = push(false, addr, 0);
    co_await until([op = op.get()] { return op->done; });
    co_return op->rdata;
  }
  Task<> write(uint32_t addr, uint32_t data) {
    auto op = push(true, addr, data);
    co_await until([op = op.get()] { return op->done; });
  }
  bool idle() const { return q_.empty(); }
  // Cycles the access on the bus has been waiting, and its address
  uint64_t waiting(uint64_t now) const { return phase_ ? now - started_ : 0; }
  uint32_t waiting_addr() const { return q_.empty() ? 0 : q_.front()->addr; }
  void reset() {
    for (auto& op : q_) op->done = op->err = true;
    q_.clear();
    phase_ = 0;
    gap_ = 0;
  }

  void pre_edge(uint64_t now) {
    Vtn_top* t = top;
    if (phase_ == 2 && t->apb_pready_o) {
      auto op = q_.front();
      op->rdata = t->apb_prdata_o;
      op->err = t->apb_pslverr_o;
      op->done = true;
      op->finished = now;
      q_.pop_front();
      phase_ = 0;
      if (gap_max) gap_ = urand(0, gap_max);
      if (on_done) on_done(*op);
    } else if (phase_ == 1) {
      phase_ = 2;
    }
  }

  void post_edge(uint64_t now) {
    Vtn_top* t = top;
    if (phase_ == 0 && gap_) {
      gap_--;
    } else if (phase_ == 0 && !q_.empty()) {
      phase_ = 1;
      started_ = now;
      q_.front()->started = now;
      if (q_.front()->on_start) q_.front()->on_start(*q_.front());
      if (on_setup) on_setup(*q_.front());
    }
    t->apb_psel_i = phase_ != 0;
    t->apb_penable_i = phase_ == 2;
    if (phase_ != 0) {
      t->apb_pwrite_i = q_.front()->write;
      t->apb_paddr_i = q_.front()->addr;
      t->apb_pwdata_i = q_.front()->data;
      t->apb_pstrb_i = q_.front()->strb;
    }
  }

 private:
  std::deque<RegOpP> q_;
  int phase_ = 0;
  unsigned gap_ = 0;
  uint64_t started_ = 0;
};

// Q-channel power controller, answers a wake in four cycles
class QChan {
 public:
  enum State { RUN, REQUEST, STOPPED, EXIT, DENIED, HELD };
  Vtn_top* top;
  State state = EXIT;
  bool hold_at_reset = false;  // keep qreqn_i low through the next reset
  uint64_t accepts = 0, denies = 0, wakes = 0;
  uint64_t wake_seen = 0, run_again = 0;
  // Peer freedoms, off by default: qreqn_i raised 4 to wake_max cycles
  // after qactive_o, and kept low for up to deny_max cycles after a deny
  unsigned wake_max = 0, deny_max = 0;
  // A power controller need not stop clk_i in Q_STOPPED
  bool clock_runs = false;

  explicit QChan(Vtn_top* t) : top(t) {}

  void request() {
    if (state == RUN) state = REQUEST;
  }
  // Raise qreqn_i after a reset that left it low, or from Q_STOPPED before
  // any wake
  void release() {
    if (state != HELD && state != STOPPED) return;
    state = EXIT;
    wake_count_ = 0;
  }
  // The clock restarts when the power controller raises qreqn_i again
  bool clock_stopped() const { return state == STOPPED && !clock_runs; }
  bool requesting() const { return state == REQUEST || state == STOPPED || state == HELD; }
  // A reset leaves the device stopped, and it leaves Q_STOPPED as soon as it
  // sees qreqn_i high
  void reset() {
    state = hold_at_reset ? HELD : EXIT;
    hold_at_reset = false;
    wake_count_ = 0;
    deny_left_ = 0;
  }

  // rst_ni rose before the edge of cycle now. With qreqn_i high the first
  // Q_RUN cycle is six edges later.
  void reset_done(uint64_t now) {
    exit_from_ = now;
    exit_edges_ = 6;
  }

  // Runs every cycle, with or without the clock
  void step(uint64_t now) {
    Vtn_top* t = top;
    TB_CHECK(t->qacceptn_o || !t->qdeny_o, "Q-channel accept and deny together");
    if (state == RUN) {
      TB_CHECK(t->qacceptn_o, "Q-channel accept with no request");
      TB_CHECK(!t->qdeny_o, "Q-channel deny with no request");
    }
    if (state == HELD || state == EXIT) {
      TB_CHECK(!t->qdeny_o, "Q-channel deny %s", state == HELD ? "while stopped after reset" : "during the exit");
    }
    switch (state) {
      case RUN:
        break;
      case REQUEST:
        // The synchronizer and one cycle in Q_REQUEST put the answer four
        // cycles after qreqn_i fell
        if (!t->qreqn_i && now < fall_at + 4)
          TB_CHECK(t->qacceptn_o && !t->qdeny_o, "Q-channel answer %llu cycles after qreqn_i fell",
                   (unsigned long long)(now - fall_at));
        if (!t->qreqn_i && now == fall_at + 4)
          TB_CHECK(!t->qacceptn_o || t->qdeny_o, "no Q-channel answer 4 cycles after qreqn_i fell");
        // It accepts only with aspm_idle_o high and no register access or
        // FLR in the Q_REQUEST cycle
        if (!t->qreqn_i && now == fall_at + 3)
          may_accept_ = t->aspm_idle_o && !t->s_axil_awvalid_i && !t->s_axil_arvalid_i && !t->apb_psel_i &&
                        !t->flr_req_i;
        if (!t->qreqn_i && now == fall_at + 4 && !t->qacceptn_o)
          TB_CHECK(may_accept_, "Q-channel accepted with aspm_idle_o low or an access in the Q_REQUEST cycle");
        if (!t->qacceptn_o) {
          state = STOPPED;
          accepts++;
        } else if (t->qdeny_o) {
          state = DENIED;
          denies++;
          if (deny_max) deny_left_ = urand(0, deny_max);
        }
        break;
      case STOPPED:
        TB_CHECK(!t->qacceptn_o && !t->qdeny_o, "Q-channel qacceptn_o %u qdeny_o %u in Q_STOPPED", t->qacceptn_o,
                 t->qdeny_o);
        if (t->qactive_o && wake_count_ == 0) {
          wake_count_ = 1;
          wake_seen = now;
          wake_after_ = wake_max > 4 ? urand(4, wake_max) : 4;
        } else if (wake_count_ > 0 && ++wake_count_ > wake_after_) {
          state = EXIT;
          wake_count_ = 0;
          wakes++;
        }
        break;
      case EXIT:
        if (now < exit_from_ + exit_edges_)
          TB_CHECK(!t->qacceptn_o, "Q-channel back in Q_RUN %llu cycles after qreqn_i rose, before %u",
                   (unsigned long long)(now - exit_from_), exit_edges_);
        if (now == exit_from_ + exit_edges_)
          TB_CHECK(t->qacceptn_o, "Q-channel not in Q_RUN %u cycles after qreqn_i rose", exit_edges_);
        if (t->qacceptn_o) {
          state = RUN;
          run_again = now;
        }
        break;
      case DENIED:
        // The deny holds while the power controller keeps qreqn_i low, and
        // until the device has seen qreqn_i high
        TB_CHECK(t->qacceptn_o, "Q-channel accept while denied");
        if (deny_left_) {
          deny_left_--;
          TB_CHECK(t->qdeny_o, "Q-channel deny dropped while qreqn_i is low");
        } else if (!t->qdeny_o) {
          TB_CHECK(now > rise_at + 2, "Q-channel deny fell %llu cycles after qreqn_i rose",
                   (unsigned long long)(now - rise_at));
          state = RUN;
        } else {
          TB_CHECK(now <= rise_at + DENY_FALL, "Q-channel deny still high %llu cycles after qreqn_i rose",
                   (unsigned long long)(now - rise_at));
        }
        break;
      case HELD:
        TB_CHECK(!t->qacceptn_o, "Q-channel accept high while stopped after reset");
        break;
    }
    bool level = !(requesting() || (state == DENIED && deny_left_));
    if (level != (bool)t->qreqn_i) {
      (level ? rise_at : fall_at) = now;
      if (level && state == EXIT) {
        exit_from_ = now;
        exit_edges_ = 4;
      }
    }
    t->qreqn_i = level;
  }

  // Cycles in which qreqn_i last fell and rose, driven before that cycle's
  // edge
  uint64_t fall_at = 0, rise_at = 0;
  // The testbench's own bound for the fall of a deny, which the
  // specification leaves open
  static constexpr uint64_t DENY_FALL = 16;

 private:
  unsigned wake_count_ = 0, wake_after_ = 4, deny_left_ = 0;
  uint64_t exit_from_ = 0;
  unsigned exit_edges_ = 4;
  bool may_accept_ = false;
};

}  // namespace tb
