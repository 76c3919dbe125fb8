// PCIe controller model on the host AXI4 master
#pragma once

#include <deque>
#include <functional>
#include <map>

#include "Vtn_top.h"
#include "core.h"
#include "mem.h"

namespace tb {

enum class HResp { OK, POISON, UR, CA };

struct HostRead {
  unsigned id;
  uint64_t addr;
  unsigned len;
  uint64_t due;
  unsigned beat = 0;
  HResp resp = HResp::OK;
  int fault_beat = -1;  // the only beat that carries resp, or every beat when negative
  uint64_t issued = 0;
  uint64_t fault_at = 0;  // cycle the first faulty beat was taken
  uint64_t ar_seq = 0;    // ARs taken up to and including this one
  uint64_t writes_before = 0;  // AWs taken before this read
};

struct HostWrite {
  uint64_t addr;
  unsigned len;
  std::vector<Beat> data;
  std::vector<uint32_t> strb;
  uint64_t aw_cycle = 0;
  uint64_t presented = 0;  // cycle AWVALID rose
  uint64_t cycle = 0;
};

// Ready or valid held back in runs of 1 to max cycles, started with a
// chance of rate per cycle. Draws nothing while max is 0, so a test that
// leaves it off keeps its random stream.
struct Stall {
  double rate = 0.0;
  unsigned max = 0;
  unsigned left = 0;
  bool step() {
    if (!max) return false;
    if (left) {
      left--;
      return true;
    }
    if (!chance(rate)) return false;
    left = urand(1, max) - 1;
    return true;
  }
};

// Payload held while valid and not ready
template <typename T>
struct HoldCheck {
  const char* name;
  bool pending = false;
  T last{};
  void step(bool valid, bool ready, const T& payload) {
    if (pending) {
      if (!valid)
        fail("%s: valid dropped before ready", name);
      else if (!(payload == last))
        fail("%s: payload changed while waiting for ready", name);
    }
    pending = valid && !ready;
    last = payload;
  }
  void reset() { pending = false; }
};

class HostAxi {
 public:
  Vtn_top* top;
  SparseMem mem;
  unsigned lat_min = 200, lat_max = 1000;
  unsigned wlat_min = 20, wlat_max = 120;
  double bp = 0.0;  // chance a ready or valid is held back in a cycle
  bool hold_ar = false;  // ARREADY held low
  bool hold_aw = false;  // AWREADY held low
  // Peer freedoms, each off by default
  Stall ar_stall, aw_stall, w_stall, r_stall, b_stall;
  bool ar_waits_r = false;    // ARREADY low while an R beat is due or valid
  bool aw_waits_b = false;    // AWREADY low while any write has not had its B taken
  bool aw_waits_w = false;    // AWREADY low until WVALID was high for the AW presented (AXI allows it)
  bool r_newest_first = false;  // serve the ID whose read was taken last
  // R of a read held until every write taken before it has had its B taken,
  // as a PCIe read may not pass a posted write
  bool reads_wait_writes = false;
  // R held until a later AR is taken, or for r_batch_wait cycles past due
  bool r_waits_ar = false;
  unsigned r_batch_wait = 2000;
  // B held until a later AW is taken, or for b_batch_wait cycles past due
  bool b_waits_aw = false;
  unsigned b_batch_wait = 2000;
  std::function<HResp(uint64_t addr)> inject;
  // 512-byte blocks whose reads fail, ahead of inject. A read never crosses
  // a 512-byte boundary, so its start address names its block.
  std::map<uint64_t, HResp> bad_blocks;
  // Beat of a failed read that carries the fault, -1 for all of them
  std::function<int(const HostRead&)> inject_beat;
  // Write response for a finished write burst: 0 OKAY, 2 SLVERR, 3 DECERR
  std::function<uint8_t(const HostWrite&)> write_resp;
  std::function<bool(uint64_t addr)> hold_read;  // hold back matching responses
  std::function<void(const HostRead&)> on_ar;
  std::function<void(const HostRead&)> on_rdone;
  std::function<void(const HostWrite&)> on_write;
  unsigned bresp_err_next = 0;
  unsigned stray_r = 0, stray_b = 0;  // responses to send with nothing outstanding
  // Strays among real traffic: an R beat on an ID with no read outstanding
  // while other IDs have reads, and a B with a nonzero ID at any time
  unsigned stray_r_busy = 0, stray_b_busy = 0;
  // Stray R beats on the ID that AR presents, whose read the host has not
  // taken at an earlier edge
  unsigned stray_r_ar = 0;
  HResp stray_resp = HResp::OK;
  std::function<void(bool r, unsigned id)> on_stray;

  // Reads stop at a reset. Reads already started inside the block may still
  // reach AR, at most late_read_limit of them from the stop cycle on, and one
  // more fails the test, also when taken before the stop was armed.
  uint64_t stop_from = UINT64_MAX;
  unsigned late_read_limit = 5;

  // Figures
  uint64_t r_beats = 0, r_payload_beats = 0, w_beats = 0, w_payload_beats = 0;
  std::function<bool(uint64_t addr)> is_data_addr;

  explicit HostAxi(Vtn_top* t) : top(t) {}

  size_t reads_outstanding() const {
    size_t n = 0;
    for (auto& q : rq_) n += q.second.size();
    return n;
  }
  // Reads, and beats still to come, of the reads whose address matches
  template <typename F>
  size_t reads_outstanding(F match) const {
    size_t n = 0;
    for (auto& q : rq_)
      for (auto& r : q.second) n += match(r.addr);
    return n;
  }
  template <typename F>
  size_t beats_outstanding(F match) const {
    size_t n = 0;
    for (auto& q : rq_)
      for (auto& r : q.second)
        if (match(r.addr)) n += r.len + 1 - r.beat;
    return n;
  }
  size_t writes_outstanding() const { return awq_.size() + bq_.size() + w_lead_open_; }
  size_t aw_waiting() const { return awq_.size(); }  // AW taken, W not yet complete
  uint64_t oldest_aw_waiting() const { return awq_.empty() ? UINT64_MAX : awq_.front().aw_cycle; }
  bool idle() const { return reads_outstanding() == 0 && writes_outstanding() == 0 && !r_valid_; }

  void stop_reads_from(uint64_t cycle) {
    stop_from = cycle;
    late_reads_ = 0;
    for (auto& [taken, addr] : ar_log_) late_read(taken, addr);
  }
  void allow_reads() { stop_from = UINT64_MAX; }

  void reset() {
    ar_log_.clear();
    rq_.clear();
    awq_.clear();
    w_lead_open_ = false;
    bq_.clear();
    bq_aw_.clear();
    b_taken_ = aw_count_;
    r_valid_ = r_stray_ = false;
    b_valid_ = b_stray_ = false;
    stray_r = stray_b = stray_r_busy = stray_b_busy = stray_r_ar = 0;
    ar_hold_.reset();
    aw_hold_.reset();
    w_hold_.reset();
    ready_ar_ = ready_aw_ = ready_w_ = false;
    aw_up_ = false;
  }

  // Sample the edge about to happen
  void pre_edge(uint64_t now) {
    Vtn_top* t = top;

    // Channel hold rules
    ar_hold_.step(t->m_host_arvalid_o, ready_ar_,
                  std::make_tuple((uint64_t)t->m_host_arid_o, (uint64_t)t->m_host_araddr_o, (uint64_t)t->m_host_arlen_o,
                                  (uint64_t)t->m_host_arsize_o, (uint64_t)t->m_host_arburst_o));
    aw_hold_.step(t->m_host_awvalid_o, ready_aw_,
                  std::make_tuple((uint64_t)t->m_host_awid_o, (uint64_t)t->m_host_awaddr_o, (uint64_t)t->m_host_awlen_o,
                                  (uint64_t)t->m_host_awsize_o, (uint64_t)t->m_host_awburst_o));
    Beat wd = beat_of(t->m_host_wdata_o);
    w_hold_.step(t->m_host_wvalid_o, ready_w_,
                 std::make_tuple(wd, (uint64_t)t->m_host_wstrb_o, (uint64_t)t->m_host_wlast_o));

    // AR
    if (t->m_host_arvalid_o && ready_ar_) {
      HostRead r;
      r.id = t->m_host_arid_o;
      r.addr = t->m_host_araddr_o;
      r.len = t->m_host_arlen_o;
      r.issued = now;
      r.due = now + urand(lat_min, lat_max);
      uint64_t start = r.addr & ~31ull;
      uint64_t end = start + 32ull * (r.len + 1) - 1;
      TB_CHECK(r.len <= 15, "host AR len %u above 16 beats at %llx", r.len, (unsigned long long)r.addr);
      TB_CHECK(t->m_host_arsize_o == 5, "host AR size %u", t->m_host_arsize_o);
      TB_CHECK(t->m_host_arburst_o == 1, "host AR burst %u", t->m_host_arburst_o);
      TB_CHECK((start >> 12) == (end >> 12), "host AR crosses 4 KiB at %llx len %u", (unsigned long long)r.addr, r.len);
      TB_CHECK(r.id < 64, "host ARID %u", r.id);
      late_read(now, r.addr);
      ar_count_++;
      r.ar_seq = ar_count_;
      r.writes_before = aw_count_;
      ar_log_.push_back({now, r.addr});
      if (ar_log_.size() > 256) ar_log_.pop_front();
      auto bad = bad_blocks.find(r.addr & ~511ull);
      r.resp = bad != bad_blocks.end() ? bad->second : inject ? inject(r.addr) : HResp::OK;
      if (r.resp != HResp::OK && inject_beat) r.fault_beat = inject_beat(r);
      auto& q = rq_[r.id];
      if (!q.empty() && q.back().due > r.due) r.due = q.back().due;
      q.push_back(r);
      if (on_ar) on_ar(q.back());
    }

    // R. A stray must still find its ID free at the edge that takes it,
    // where an AR taken at this same edge leaves it free.
    if (r_valid_ && t->m_host_rready_o && r_stray_) {
      auto q = rq_.find(r_id_);
      if (q != rq_.end() && q->second.front().issued < now)
        fail("host model bug: stray R on ID %u taken while a read of that ID is outstanding", r_id_);
      r_valid_ = r_stray_ = false;
      // A test may zero the count while a picked beat waits for its edge
      unsigned& left = r_stray_ar_ ? stray_r_ar : r_stray_busy_ ? stray_r_busy : stray_r;
      if (left) left--;
      if (on_stray) on_stray(true, r_id_);
    } else if (r_valid_ && t->m_host_rready_o) {
      auto& q = rq_[r_id_];
      HostRead& r = q.front();
      if (r_fault_ && !r.fault_at) r.fault_at = now;
      r_beats++;
      if (r_payload_) r_payload_beats++;
      r.beat++;
      if (r.beat > r.len) {
        HostRead done = r;
        q.pop_front();
        if (q.empty()) rq_.erase(r_id_);
        if (on_rdone) on_rdone(done);
      }
      r_valid_ = false;
    }

    // AW
    if (t->m_host_awvalid_o && !aw_up_) {
      aw_up_ = true;
      aw_since_ = now;
    }
    bool aw_taken = t->m_host_awvalid_o && ready_aw_;
    if (aw_taken) {
      HostWrite w;
      w.addr = t->m_host_awaddr_o;
      w.len = t->m_host_awlen_o;
      w.aw_cycle = now;
      w.presented = aw_since_;
      aw_up_ = false;
      aw_count_++;
      uint64_t start = w.addr & ~31ull;
      uint64_t end = start + 32ull * (w.len + 1) - 1;
      TB_CHECK(w.len <= 7, "host AW len %u above 8 beats", w.len);
      TB_CHECK(t->m_host_awsize_o == 5, "host AW size %u", t->m_host_awsize_o);
      TB_CHECK(t->m_host_awburst_o == 1, "host AW burst %u", t->m_host_awburst_o);
      TB_CHECK(t->m_host_awid_o == 0, "host AWID %u is not 0", t->m_host_awid_o);
      TB_CHECK((start >> 12) == (end >> 12), "host AW crosses 4 KiB at %llx len %u", (unsigned long long)w.addr, w.len);
      if (w_lead_open_) {
        TB_CHECK(w_lead_.addr == w.addr && w_lead_.len == w.len, "host AW %llx len %u taken for W beats of %llx len %u",
                 (unsigned long long)w.addr, w.len, (unsigned long long)w_lead_.addr, w_lead_.len);
        w.data = std::move(w_lead_.data);
        w.strb = std::move(w_lead_.strb);
        w_lead_open_ = false;
      }
      awq_.push_back(w);
      if (w.data.size() == w.len + 1) finish_write(now);
    }

    // W, for the burst whose AW was taken or else the one presented. Beats
    // taken ahead of their AW are held until the AW is taken.
    bool lead_full = w_lead_open_ && w_lead_.data.size() == w_lead_.len + 1;
    bool may_lead = awq_.empty() && t->m_host_awvalid_o && !aw_taken && !lead_full;
    if (t->m_host_wvalid_o && ready_w_) {
      if (awq_.empty() && !may_lead) {
        fail("host W beat for a burst whose AW is neither presented nor taken");
      } else {
        if (awq_.empty() && !w_lead_open_) {
          w_lead_ = HostWrite{};
          w_lead_.addr = t->m_host_awaddr_o;
          w_lead_.len = t->m_host_awlen_o;
          w_lead_open_ = true;
        }
        HostWrite& w = awq_.empty() ? w_lead_ : awq_.front();
        w.data.push_back(wd);
        w.strb.push_back(t->m_host_wstrb_o);
        w_beats++;
        bool last = w.data.size() == w.len + 1;
        TB_CHECK(t->m_host_wlast_o == last, "host WLAST %d on beat %zu of %u", t->m_host_wlast_o, w.data.size(),
                 w.len + 1);
        if (last && !awq_.empty()) finish_write(now);
      }
    } else if (t->m_host_wvalid_o && awq_.empty() && !may_lead) {
      fail("host WVALID for a burst whose AW is neither presented nor taken");
    }

    // B
    if (b_valid_ && t->m_host_bready_o && b_stray_) {
      b_valid_ = b_stray_ = false;
      unsigned& left = b_stray_id_ ? stray_b_busy : stray_b;
      if (left) left--;
      if (on_stray) on_stray(false, b_stray_id_);
    } else if (b_valid_ && t->m_host_bready_o) {
      b_valid_ = false;
      bq_.pop_front();
      bq_aw_.pop_front();
      b_taken_++;
    }
  }

  // Drive the inputs for the next cycle
  void post_edge(uint64_t now) {
    Vtn_top* t = top;
    ready_ar_ = !hold_ar && !chance(bp);
    ready_aw_ = !hold_aw && !chance(bp);
    ready_w_ = !chance(bp);
    if (ar_stall.step()) ready_ar_ = false;
    if (aw_stall.step()) ready_aw_ = false;
    if (w_stall.step()) ready_w_ = false;
    if (ar_waits_r && (r_valid_ || beat_due(now))) ready_ar_ = false;
    if (aw_waits_b && (!awq_.empty() || !bq_.empty())) ready_aw_ = false;
    // Beats already taken for the presented AW count as WVALID seen
    if (aw_waits_w && !t->m_host_wvalid_o && !w_lead_open_) ready_aw_ = false;
    t->m_host_arready_i = ready_ar_;
    t->m_host_awready_i = ready_aw_;
    t->m_host_wready_i = ready_w_;

    if (!r_valid_ && stray_r) pick_stray();
    if (!r_valid_ && stray_r_busy) pick_busy_stray();
    if (!r_valid_ && stray_r_ar) pick_ar_stray();
    if (!r_valid_ && !chance(bp) && !r_stall.step()) pick_beat(now);
    t->m_host_rvalid_i = r_valid_;
    if (r_valid_) {
      beat_to(t->m_host_rdata_i, r_beat_);
      t->m_host_rid_i = r_id_;
      t->m_host_rlast_i = r_last_;
      t->m_host_rresp_i = r_resp_;
      t->m_host_ruser_i = r_user_;
    }

    if (!b_valid_ && stray_b && bq_.empty() && awq_.empty() && !t->m_host_awvalid_o) {
      b_valid_ = b_stray_ = true;
      b_stray_id_ = 0;
    }
    if (!b_valid_ && stray_b_busy && chance(0.5)) {
      b_valid_ = b_stray_ = true;
      b_stray_id_ = urand(1, 63);
    }
    if (!b_valid_ && !bq_.empty() && bq_.front().first <= now && !chance(bp) && !b_stall.step() && b_free(now))
      b_valid_ = true;
    t->m_host_bvalid_i = b_valid_;
    t->m_host_bid_i = b_stray_ ? b_stray_id_ : 0;
    t->m_host_bresp_i = b_valid_ && !b_stray_ ? bq_.front().second : 0;
  }

 private:
  void late_read(uint64_t taken, uint64_t addr) {
    if (taken < stop_from) return;
    if (++late_reads_ <= late_read_limit) return;
    fail("host AR %llx taken @%llu is read %u after reads stopped @%llu", (unsigned long long)addr,
         (unsigned long long)taken, late_reads_, (unsigned long long)stop_from);
  }

  // One beat on the highest ID with no read outstanding and none being asked for
  void pick_stray() {
    if (!rq_.empty() || top->m_host_arvalid_o) return;
    r_id_ = 63;
    r_beat_.fill(0xa5);
    r_last_ = true;
    r_resp_ = 0;
    r_user_ = false;
    r_payload_ = false;
    r_fault_ = false;
    r_valid_ = r_stray_ = true;
    r_stray_busy_ = r_stray_ar_ = false;
  }

  // One beat on a free ID while other IDs have reads outstanding. A read is
  // outstanding from the edge after its AR handshake until its RLAST is
  // taken, and rq_ holds exactly those reads for the next edge. A read the
  // block has granted but not yet shown on AR is not outstanding, so its ID
  // stays free and a beat on it must be dropped as a stray. We also leave
  // out the ID that AR presents now, whose AR may be taken at the same edge
  // as the beat, because stray_r_ar covers that case on its own.
  void pick_busy_stray() {
    if (rq_.empty() || !chance(0.5)) return;
    std::vector<unsigned> free;
    for (unsigned id = 0; id < 64; id++)
      if (!rq_.count(id) && !(top->m_host_arvalid_o && top->m_host_arid_o == id)) free.push_back(id);
    if (free.empty()) return;
    r_id_ = free[urand(0, free.size() - 1)];
    for (auto& b : r_beat_) b = urand(0, 255);
    r_last_ = chance(0.5);
    r_resp_ = stray_resp == HResp::CA ? 2 : stray_resp == HResp::UR ? 3 : 0;
    r_user_ = stray_resp == HResp::POISON;
    r_payload_ = false;
    r_fault_ = false;
    r_valid_ = r_stray_ = r_stray_busy_ = true;
    r_stray_ar_ = false;
  }

  // One beat on the ID that AR presents now, if the host has no read of that
  // ID. The AR may be taken at the same edge as the beat, which AXI does not
  // allow for a real answer, so the beat belongs to no read either way.
  void pick_ar_stray() {
    if (!top->m_host_arvalid_o || rq_.count(top->m_host_arid_o) || !chance(0.5)) return;
    r_id_ = top->m_host_arid_o;
    for (auto& b : r_beat_) b = urand(0, 255);
    r_last_ = chance(0.5);
    r_resp_ = stray_resp == HResp::CA ? 2 : stray_resp == HResp::UR ? 3 : 0;
    r_user_ = stray_resp == HResp::POISON;
    r_payload_ = false;
    r_fault_ = false;
    r_valid_ = r_stray_ = r_stray_ar_ = true;
    r_stray_busy_ = false;
  }

  // A read whose beats may go out now
  bool eligible(const HostRead& r, uint64_t now) const {
    if (r.due > now || (hold_read && hold_read(r.addr))) return false;
    if (reads_wait_writes && b_taken_ < r.writes_before) return false;
    return !r_waits_ar || ar_count_ > r.ar_seq || now >= r.due + r_batch_wait;
  }
  bool beat_due(uint64_t now) const {
    for (auto& [id, q] : rq_)
      if (!q.empty() && eligible(q.front(), now)) return true;
    return false;
  }
  bool b_free(uint64_t now) const {
    return !b_waits_aw || aw_count_ > bq_aw_.front() || now >= bq_.front().first + b_batch_wait;
  }

  void pick_beat(uint64_t now) {
    std::vector<unsigned> ready;
    for (auto& [id, q] : rq_)
      if (!q.empty() && eligible(q.front(), now)) ready.push_back(id);
    if (ready.empty()) return;
    unsigned id = ready[urand(0, ready.size() - 1)];
    if (r_newest_first)
      for (unsigned k : ready)
        if (rq_[k].front().issued > rq_[id].front().issued) id = k;
    HostRead& r = rq_[id].front();
    uint64_t a = (r.addr & ~31ull) + 32ull * r.beat;
    mem.read(a, r_beat_.data(), 32);
    r_id_ = id;
    r_last_ = r.beat == r.len;
    bool fault = r.fault_beat < 0 || (unsigned)r.fault_beat == r.beat;
    HResp resp = fault ? r.resp : HResp::OK;
    r_resp_ = resp == HResp::CA ? 2 : resp == HResp::UR ? 3 : 0;
    r_user_ = resp == HResp::POISON;
    r_fault_ = resp != HResp::OK;
    r_payload_ = is_data_addr && is_data_addr(r.addr);
    r_valid_ = true;
  }

  void finish_write(uint64_t now) {
    HostWrite w = awq_.front();
    awq_.pop_front();
    w.cycle = now;
    unsigned nbytes = 0;
    uint64_t start = w.addr & ~31ull;
    for (size_t b = 0; b < w.data.size(); b++) {
      for (int i = 0; i < 32; i++) {
        if (!((w.strb[b] >> i) & 1)) continue;
        uint64_t a = start + 32 * b + i;
        TB_CHECK(a >= w.addr, "host W strobe below AWADDR %llx", (unsigned long long)w.addr);
        mem.set(a, w.data[b][i]);
        nbytes++;
      }
    }
    TB_CHECK(nbytes <= 256, "host write of %u bytes", nbytes);
    if (is_data_addr && is_data_addr(w.addr)) w_payload_beats += w.data.size();
    uint8_t resp = write_resp ? write_resp(w) : 0;
    if (bresp_err_next) {
      bresp_err_next--;
      resp = 2;
    }
    uint64_t due = now + urand(wlat_min, wlat_max);
    if (!bq_.empty() && bq_.back().first > due) due = bq_.back().first;
    bq_.push_back({due, resp});
    bq_aw_.push_back(aw_count_);
    if (on_write) on_write(w);
  }

  std::map<unsigned, std::deque<HostRead>> rq_;
  std::deque<HostWrite> awq_;
  std::deque<std::pair<uint64_t, uint8_t>> bq_;
  std::deque<uint64_t> bq_aw_;  // AWs taken when each write finished
  uint64_t ar_count_ = 0, aw_count_ = 0, b_taken_ = 0;
  bool ready_ar_ = false, ready_aw_ = false, ready_w_ = false;
  bool aw_up_ = false;
  HostWrite w_lead_{};  // W beats taken before their AW
  bool w_lead_open_ = false;
  uint64_t aw_since_ = 0;
  std::deque<std::pair<uint64_t, uint64_t>> ar_log_;
  unsigned late_reads_ = 0;
  bool r_valid_ = false, r_last_ = false, r_user_ = false, r_payload_ = false, r_fault_ = false;
  bool r_stray_busy_ = false, r_stray_ar_ = false;
  unsigned b_stray_id_ = 0;
  unsigned r_id_ = 0, r_resp_ = 0;
  Beat r_beat_{};
  bool b_valid_ = false;
  bool r_stray_ = false, b_stray_ = false;
  HoldCheck<std::tuple<uint64_t, uint64_t, uint64_t, uint64_t, uint64_t>> ar_hold_{"host AR"}, aw_hold_{"host AW"};
  HoldCheck<std::tuple<Beat, uint64_t, uint64_t>> w_hold_{"host W"};
};

}  // namespace tb
