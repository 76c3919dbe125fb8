// tn_hif unit testbench
#include <algorithm>
#include <array>

#include "Vtn_hif.h"
#include "tb.h"

static const Layout L_HRD{{"addr", 64}, {"len", 4}, {"ctx", 16}};
static const Layout L_BEAT{{"data", 256}, {"ctx", 16}, {"last", 1}, {"resp", 2}};
static const Layout L_HWR{{"addr", 64}, {"len", 4}};
static const Layout L_HWB{{"data", 256}, {"strb", 32}, {"last", 1}};

enum Client { SQF, PRP, DMA, CLIENTS };
static const char* const CLIENT_NAME[CLIENTS] = {"sqf", "prp", "dma"};

// Buffer room of each client from the design specification, and each client's own limit on
// reads in flight
static const unsigned BUF_BEATS[CLIENTS] = {256, 128, 1024};
static const unsigned MAX_READS[CLIENTS] = {16, 16, 64};

constexpr unsigned CTRL_RIDS = 4;
constexpr unsigned HOST_RIDS = 64;
constexpr uint64_t PAGE = 4096;
constexpr int HRESP_OK = 0, HRESP_POISON = 1, HRESP_UR = 2, HRESP_CA = 3;
constexpr int AXI_OKAY = 0, AXI_SLVERR = 2, AXI_DECERR = 3;

static uint64_t beat_word(uint64_t addr, unsigned beat, int q) {
  uint64_t x = (addr + 32ull * beat + 8ull * unsigned(q)) * 0x9e3779b97f4a7c15ull;
  return x ^ (x >> 31) ^ (x << 7);
}

struct Read {
  int client = 0;
  uint64_t addr = 0;
  unsigned len = 0, ctx = 0, id = 0;
  uint64_t granted = 0, ready_at = 0, done = 0;
  unsigned sent = 0, taken = 0;
  int bad_beat = -1;
  int error = HRESP_OK;
  std::vector<uint64_t> sent_cycle;
};

struct ClientModel {
  bool valid = false;
  int pending = -1;  // read on offer
  std::map<unsigned, int> open;
  unsigned outstanding = 0, held_beats = 0;
  unsigned next_ctx = 1;

  // Traffic shape
  bool enabled = false;
  bool one_at_a_time = false;
  int req_percent = 50, ready_percent = 100;
  int min_len = 0, max_len = 15;
  int total = 0;  // reads still to issue, or -1 for no limit
  uint64_t stall_from = 0, stall_to = 0;

  // Results
  uint64_t beats_taken = 0, window_beats = 0;
  bool always_ready = true;
};

// Write clients: a request with all of its beats in hand, then its beats in order
enum Writer { W_DMA, W_CQ, W_IRQ, WRITERS };
static const char* const WRITER_NAME[WRITERS] = {"dma", "cq", "irq"};

struct Write {
  int writer = 0;
  uint64_t addr = 0;
  unsigned len = 0;
};

struct WriterModel {
  int total = 0;  // writes still to request
  int req_percent = 50, beat_percent = 100;
  unsigned max_len = 7;
  bool valid = false, beat_valid = false;
  Write offered;
  std::deque<size_t> held;  // accepted writes whose beats are still to go
  unsigned beat = 0;
};

static uint64_t write_word(uint64_t addr, unsigned beat, int q) { return ~beat_word(addr, beat, q); }

struct Bench {
  Run& run;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtn_hif> dut;

  std::vector<Read> reads;
  std::array<ClientModel, CLIENTS> cm;
  std::deque<int> granted;                  // in grant order, waiting for AR
  std::vector<std::deque<int>> by_id;       // host view of the reads on each ID
  int r_on_bus = -1;
  int stray_id = -1;    // stray beat on the bus
  int stray_b_id = -1;  // stray B on the bus
  int min_latency = 20, max_latency = 100;
  int error_percent = 0, arready_percent = 100, beat_gap_percent = 0, stray_percent = 0;
  // Strays on the ID that AR presents, whose read the host has not taken
  int ar_stray_percent = 0;
  uint64_t strays_sent = 0, stray_events = 0;
  uint64_t reset_done = 0;  // cycle of the first edge after the last reset
  bool clear_now = false;

  // Write side: writes in acceptance order and the host's view of them
  std::array<WriterModel, WRITERS> wm;
  std::vector<Write> writes;
  uint64_t aw_taken = 0, w_bursts = 0, b_sent = 0;
  unsigned w_beat = 0;
  // AWREADY low until WVALID has been high for the burst of the AW presented
  bool aw_waits_w = false;
  int awready_percent = 100, wready_percent = 100;
  uint64_t early_w_beats = 0, w_ahead_cycles = 0;

  // With gate set the unit is clocked only as tn_top does: after a cycle with busy_o or one of its
  // input valids high
  bool gate = false;
  uint64_t gated_cycles = 0;
  // With stopped set, ret_i is high and the unit gets no edge, as in Q_STOPPED, while the host
  // still completes R and B on the root clock
  bool stopped = false;
  uint64_t window_from = 0, window_to = 0;

  Bench(Run& r, int argc, char** argv) : run(r), by_id(HOST_RIDS) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_hif>(ctx.get());
    reset();
  }

  void drive_idle() {
    dut->clr_i = dut->ret_i = 0;
    dut->sqf_rd_valid_i = dut->prp_rd_valid_i = dut->dma_rd_valid_i = 0;
    dut->sqf_rdb_ready_i = dut->prp_rdb_ready_i = dut->dma_rdb_ready_i = 0;
    dut->dma_wr_valid_i = dut->cq_wr_valid_i = dut->irq_wr_valid_i = 0;
    dut->dma_wrb_valid_i = dut->cq_wrb_valid_i = dut->irq_wrb_valid_i = 0;
    dut->m_host_awready_i = dut->m_host_wready_i = 1;
    dut->m_host_bvalid_i = dut->m_host_arready_i = dut->m_host_rvalid_i = 0;
  }

  void reset() {
    drive_idle();
    pulse_reset(*dut);
  }

  // ----------------------------------------------------------------
  // Client requests
  // ----------------------------------------------------------------
  void offer(int c) {
    ClientModel& m = cm[size_t(c)];
    if (m.valid || !m.enabled || m.total == 0) return;
    if (m.outstanding >= MAX_READS[c] || (m.one_at_a_time && m.outstanding)) return;
    if (!run.chance(m.req_percent)) return;
    Read r;
    r.client = c;
    r.len = unsigned(run.range(uint64_t(m.min_len), uint64_t(m.max_len)));
    uint64_t page = (run.rand() & 0x0000fffffffff000ull) | 0x10000000ull;
    uint64_t beat = run.range(0, 127 - r.len);
    r.addr = page + 32 * beat + (c == DMA ? run.range(0, 31) : 0);
    while (m.open.count(m.next_ctx & 0xffff)) m.next_ctx++;
    r.ctx = m.next_ctx++ & 0xffff;
    if (error_percent && run.chance(error_percent)) {
      r.bad_beat = int(run.range(0, r.len));
      r.error = int(run.range(HRESP_POISON, HRESP_CA));
    }
    r.sent_cycle.resize(r.len + 1);
    reads.push_back(r);
    m.pending = int(reads.size()) - 1;
    m.valid = true;
    if (m.total > 0) m.total--;
  }

  void drive_request(int c, uint8_t& valid, VlWide<3>& port) {
    ClientModel& m = cm[size_t(c)];
    valid = m.valid;
    if (!m.valid) return;
    const Read& r = reads[size_t(m.pending)];
    Bits b(L_HRD.width);
    b.set(L_HRD, "addr", r.addr);
    b.set(L_HRD, "len", r.len);
    b.set(L_HRD, "ctx", r.ctx);
    to_port(port, b);
  }

  bool ready_now(int c) {
    ClientModel& m = cm[size_t(c)];
    bool stalled = run.cycle >= m.stall_from && run.cycle < m.stall_to;
    bool ready = !stalled && run.chance(m.ready_percent);
    if (!ready) m.always_ready = false;
    return ready;
  }

  // ----------------------------------------------------------------
  // Host R
  // ----------------------------------------------------------------
  // A stray beat goes out only on an ID with no read open or being granted, so the unit cannot
  // mistake it for a real one
  bool pick_stray() {
    if (!stray_percent || !granted.empty() || !run.chance(stray_percent)) return false;
    for (const auto& m : cm)
      if (m.valid) return false;
    unsigned id = unsigned(run.range(0, HOST_RIDS - 1));
    if (!by_id[id].empty()) return false;
    stray_id = int(id);
    dut->m_host_rvalid_i = 1;
    dut->m_host_rid_i = uint8_t(id);
    dut->m_host_rlast_i = run.chance(50);
    dut->m_host_rresp_i = AXI_OKAY;
    dut->m_host_ruser_i = 0;
    return true;
  }

  // A stray beat on the ID that AR presents in this cycle. Its read is granted, but the host has
  // not taken the AR at an earlier edge, so the beat belongs to no read even if the AR is taken
  // at the same edge.
  bool pick_ar_stray() {
    if (!ar_stray_percent || !dut->m_host_arvalid_o || !run.chance(ar_stray_percent)) return false;
    unsigned id = dut->m_host_arid_o;
    if (!by_id[id].empty()) return false;
    stray_id = int(id);
    dut->m_host_rvalid_i = 1;
    dut->m_host_rid_i = uint8_t(id);
    dut->m_host_rlast_i = run.chance(50);
    dut->m_host_rresp_i = AXI_OKAY;
    dut->m_host_ruser_i = 0;
    return true;
  }

  void drive_r() {
    if (r_on_bus < 0 && stray_id < 0 && (pick_stray() || pick_ar_stray())) return;
    if (stray_id >= 0) return;
    if (r_on_bus < 0 && !run.chance(beat_gap_percent)) {
      std::vector<int> due;
      for (unsigned id = 0; id < HOST_RIDS; id++) {
        if (by_id[id].empty()) continue;
        int i = by_id[id].front();
        if (reads[size_t(i)].ready_at <= run.cycle) due.push_back(i);
      }
      if (!due.empty()) r_on_bus = due[run.rand() % due.size()];
    }
    dut->m_host_rvalid_i = r_on_bus >= 0;
    if (r_on_bus < 0) return;
    const Read& r = reads[size_t(r_on_bus)];
    Bits data(256);
    for (int q = 0; q < 4; q++) data.set(64 * q, 64, beat_word(r.addr, r.sent, q));
    to_port(dut->m_host_rdata_i, data);
    dut->m_host_rid_i = uint8_t(r.id);
    dut->m_host_rlast_i = r.sent == r.len;
    bool bad = r.bad_beat >= 0 && int(r.sent) >= r.bad_beat;
    dut->m_host_rresp_i = !bad                      ? AXI_OKAY
                          : r.error == HRESP_UR ? AXI_DECERR
                          : r.error == HRESP_CA ? AXI_SLVERR
                                                : AXI_OKAY;
    dut->m_host_ruser_i = bad && r.error == HRESP_POISON;
  }

  // ----------------------------------------------------------------
  // Write clients and host write channels
  // ----------------------------------------------------------------
  void offer_write(int c) {
    WriterModel& m = wm[size_t(c)];
    if (m.valid || m.total == 0 || !run.chance(m.req_percent)) return;
    Write w;
    w.writer = c;
    w.len = unsigned(run.range(0, m.max_len));
    uint64_t page = (run.rand() & 0x0000fffffffff000ull) | 0x20000000ull;
    w.addr = page + 32 * run.range(0, 127 - w.len);
    m.offered = w;
    m.valid = true;
    m.total--;
  }

  void drive_writer(int c, uint8_t& valid, VlWide<3>& req, uint8_t& beat_valid, VlWide<10>& beat) {
    WriterModel& m = wm[size_t(c)];
    valid = m.valid;
    Bits r(L_HWR.width);
    r.set(L_HWR, "addr", m.offered.addr);
    r.set(L_HWR, "len", m.offered.len);
    to_port(req, r);

    // A beat once offered stays until it is taken
    if (!m.beat_valid && !m.held.empty() && run.chance(m.beat_percent)) m.beat_valid = true;
    beat_valid = m.beat_valid;
    Bits b(L_HWB.width);
    if (m.beat_valid) {
      const Write& w = writes[m.held.front()];
      for (int q = 0; q < 4; q++) b.set(64 * q + L_HWB.at("data").first, 64, write_word(w.addr, m.beat, q));
      b.set(L_HWB, "strb", 0xffffffffull);
      b.set(L_HWB, "last", m.beat == w.len);
    }
    to_port(beat, b);
  }

  void drive_writes() {
    for (int c = 0; c < WRITERS; c++) {
      if (!clear_now) offer_write(c);
    }
    drive_writer(W_DMA, dut->dma_wr_valid_i, dut->dma_wr_i, dut->dma_wrb_valid_i, dut->dma_wrb_i);
    drive_writer(W_CQ, dut->cq_wr_valid_i, dut->cq_wr_i, dut->cq_wrb_valid_i, dut->cq_wrb_i);
    drive_writer(W_IRQ, dut->irq_wr_valid_i, dut->irq_wr_i, dut->irq_wrb_valid_i, dut->irq_wrb_i);
    dut->m_host_awready_i = run.chance(awready_percent);
    dut->m_host_wready_i = run.chance(wready_percent);
    dut->m_host_bvalid_i = std::min(aw_taken, w_bursts) > b_sent;
    dut->m_host_bid_i = 0;
    dut->m_host_bresp_i = AXI_OKAY;
  }

  void on_write_accept(int c) {
    WriterModel& m = wm[size_t(c)];
    writes.push_back(m.offered);
    m.held.push_back(writes.size() - 1);
    m.valid = false;
    run.progress();
  }

  void on_write_beat(int c) {
    WriterModel& m = wm[size_t(c)];
    m.beat_valid = false;
    if (m.beat++ == writes[m.held.front()].len) {
      m.held.pop_front();
      m.beat = 0;
    }
    run.progress();
  }

  void on_aw(uint64_t addr, unsigned len) {
    if (aw_taken >= writes.size()) {
      run.error("AW without an accepted write");
      return;
    }
    const Write& w = writes[aw_taken];
    CHECK(run, addr == w.addr && len == w.len, "AW %llu is %llx len %u, expected %s write %llx len %u",
          (unsigned long long)aw_taken, (unsigned long long)addr, len, WRITER_NAME[w.writer],
          (unsigned long long)w.addr, w.len);
    aw_taken++;
    run.progress();
  }

  void on_w(const Bits& data, uint64_t strb, bool last, bool early) {
    if (w_bursts >= writes.size()) {
      run.error("W beat without an accepted write");
      return;
    }
    const Write& w = writes[w_bursts];
    for (int q = 0; q < 4; q++) {
      if (data.get(64 * q, 64) != write_word(w.addr, w_beat, q)) {
        run.error("W burst %llu beat %u: data word %d wrong", (unsigned long long)w_bursts, w_beat, q);
        break;
      }
    }
    CHECK(run, strb == 0xffffffffull, "W burst %llu beat %u: strobes %llx", (unsigned long long)w_bursts, w_beat,
          (unsigned long long)strb);
    CHECK(run, last == (w_beat == w.len), "W burst %llu beat %u: WLAST wrong", (unsigned long long)w_bursts,
          w_beat);
    if (early) early_w_beats++;
    w_beat++;
    if (last) {
      w_bursts++;
      w_beat = 0;
    }
    run.progress();
  }

  bool writes_done() const {
    for (const auto& m : wm)
      if (m.valid || m.total || !m.held.empty()) return false;
    return aw_taken == writes.size() && w_bursts == writes.size() && b_sent == writes.size();
  }

  // ----------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------
  void step() {
    dut->clr_i = clear_now;
    for (int c = 0; c < CLIENTS; c++) {
      if (!clear_now) offer(c);
    }
    drive_request(SQF, dut->sqf_rd_valid_i, dut->sqf_rd_i);
    drive_request(PRP, dut->prp_rd_valid_i, dut->prp_rd_i);
    drive_request(DMA, dut->dma_rd_valid_i, dut->dma_rd_i);
    dut->sqf_rdb_ready_i = ready_now(SQF);
    dut->prp_rdb_ready_i = ready_now(PRP);
    dut->dma_rdb_ready_i = ready_now(DMA);
    dut->m_host_arready_i = run.chance(arready_percent);
    drive_r();
    drive_writes();
    dut->ret_i = stopped;
    if (stray_b_id >= 0) {
      dut->m_host_bvalid_i = 1;
      dut->m_host_bid_i = uint8_t(stray_b_id);
    }

    dut->clk_i = 0;
    dut->eval();
    if (aw_waits_w) {
      bool w_seen = dut->m_host_wvalid_o || w_bursts > aw_taken || (w_bursts == aw_taken && w_beat > 0);
      dut->m_host_awready_i = dut->m_host_awready_i && w_seen;
      dut->eval();
    }

    bool rd_fire[CLIENTS] = {dut->sqf_rd_valid_i && dut->sqf_rd_ready_o, dut->prp_rd_valid_i && dut->prp_rd_ready_o,
                             dut->dma_rd_valid_i && dut->dma_rd_ready_o};
    bool rdb_fire[CLIENTS] = {dut->sqf_rdb_valid_o && dut->sqf_rdb_ready_i,
                              dut->prp_rdb_valid_o && dut->prp_rdb_ready_i,
                              dut->dma_rdb_valid_o && dut->dma_rdb_ready_i};
    Bits rdb[CLIENTS] = {from_port(dut->sqf_rdb_o, L_BEAT.width), from_port(dut->prp_rdb_o, L_BEAT.width),
                         from_port(dut->dma_rdb_o, L_BEAT.width)};
    bool ar_fire = dut->m_host_arvalid_o && dut->m_host_arready_i;
    unsigned ar_id = dut->m_host_arid_o;
    uint64_t ar_addr = dut->m_host_araddr_o;
    unsigned ar_len = dut->m_host_arlen_o;
    bool r_fire = dut->m_host_rvalid_i && dut->m_host_rready_o;
    bool wr_fire[WRITERS] = {dut->dma_wr_valid_i && dut->dma_wr_ready_o, dut->cq_wr_valid_i && dut->cq_wr_ready_o,
                             dut->irq_wr_valid_i && dut->irq_wr_ready_o};
    bool wrb_fire[WRITERS] = {dut->dma_wrb_valid_i && dut->dma_wrb_ready_o,
                              dut->cq_wrb_valid_i && dut->cq_wrb_ready_o,
                              dut->irq_wrb_valid_i && dut->irq_wrb_ready_o};
    bool aw_fire = dut->m_host_awvalid_o && dut->m_host_awready_i;
    uint64_t aw_addr = dut->m_host_awaddr_o;
    unsigned aw_len = dut->m_host_awlen_o;
    bool w_fire = dut->m_host_wvalid_o && dut->m_host_wready_i;
    Bits w_data = from_port(dut->m_host_wdata_o, 256);
    uint64_t w_strb = dut->m_host_wstrb_o;
    bool w_last = dut->m_host_wlast_o;
    bool b_fire = dut->m_host_bvalid_i && dut->m_host_bready_o;
    bool w_early = aw_taken <= w_bursts;

    // W may go ahead of its AW handshake, but only while that AW is presented
    CHECK(run, !dut->m_host_wvalid_o || aw_taken > w_bursts || (aw_taken == w_bursts && dut->m_host_awvalid_o),
          "WVALID for write %llu, whose AW is neither presented nor taken", (unsigned long long)w_bursts);
    CHECK(run, !dut->m_host_awvalid_o || (dut->m_host_awsize_o == 5 && dut->m_host_awburst_o == 1 &&
                                          dut->m_host_awid_o == 0),
          "AW size, burst or ID wrong");
    if (w_bursts > aw_taken) w_ahead_cycles++;

    // R may wait only for the first edge after reset
    CHECK(run, run.cycle == reset_done || dut->m_host_rready_o, "host R back-pressured");
    if (dut->evt_stray_o) stray_events++;
    bool any_valid = dut->sqf_rdb_valid_o || dut->prp_rdb_valid_o || dut->dma_rdb_valid_o || dut->m_host_arvalid_o;
    CHECK(run, !any_valid || dut->busy_o, "a valid is high while busy_o is low");
    CHECK(run, dut->m_host_arsize_o == 5 && dut->m_host_arburst_o == 1, "AR size or burst wrong");

    bool wake = dut->clr_i || dut->sqf_rd_valid_i || dut->prp_rd_valid_i || dut->dma_rd_valid_i ||
                dut->m_host_rvalid_i || dut->dma_wr_valid_i || dut->cq_wr_valid_i || dut->irq_wr_valid_i ||
                dut->m_host_bvalid_i;
    if (stopped) {
      for (int c = 0; c < CLIENTS; c++) rd_fire[c] = rdb_fire[c] = false;
      for (int c = 0; c < WRITERS; c++) wr_fire[c] = wrb_fire[c] = false;
      ar_fire = aw_fire = w_fire = false;
    } else if (gate && !dut->busy_o && !wake) {
      gated_cycles++;
      for (int c = 0; c < CLIENTS; c++) rd_fire[c] = rdb_fire[c] = false;
      for (int c = 0; c < WRITERS; c++) wr_fire[c] = wrb_fire[c] = false;
      ar_fire = r_fire = aw_fire = w_fire = b_fire = false;
    } else {
      dut->clk_i = 1;
      dut->eval();
    }
    run.cycle++;

    for (int c = 0; c < CLIENTS; c++) {
      if (rd_fire[c]) on_grant(c);
    }
    if (ar_fire) on_ar(ar_id, ar_addr, ar_len);
    for (int c = 0; c < WRITERS; c++) {
      if (wr_fire[c]) on_write_accept(c);
      if (wrb_fire[c]) on_write_beat(c);
    }
    if (aw_fire) on_aw(aw_addr, aw_len);
    if (w_fire) on_w(w_data, w_strb, w_last, w_early);
    if (b_fire && stray_b_id >= 0) {
      strays_sent++;
      stray_b_id = -1;
    } else if (b_fire) {
      b_sent++;
    }
    if (r_fire && stray_id >= 0) {
      strays_sent++;
      stray_id = -1;
    } else if (r_fire) {
      on_r();
    }
    clear_now = false;
    for (int c = 0; c < CLIENTS; c++) {
      if (rdb_fire[c]) on_beat(c, rdb[c]);
    }

    if (ctx->gotFinish()) {
      run.error("simulation stopped (assertion)");
      run.finish();
    }
    run.check_watchdog();
  }

  void on_grant(int c) {
    ClientModel& m = cm[size_t(c)];
    int i = m.pending;
    Read& r = reads[size_t(i)];
    m.valid = false;
    m.pending = -1;
    r.granted = run.cycle;
    m.open[r.ctx] = i;
    m.outstanding++;
    m.held_beats += r.len + 1;
    CHECK(run, m.held_beats <= BUF_BEATS[c], "%s read granted with %u beats held, beyond its buffer of %u",
          CLIENT_NAME[c], m.held_beats, BUF_BEATS[c]);
    granted.push_back(i);
    run.progress();
  }

  void on_ar(unsigned id, uint64_t addr, unsigned len) {
    if (granted.empty()) {
      run.error("AR without a granted request");
      return;
    }
    int i = granted.front();
    granted.pop_front();
    Read& r = reads[size_t(i)];
    CHECK(run, addr == r.addr && len == r.len, "AR %llx len %u, expected %llx len %u", (unsigned long long)addr,
          len, (unsigned long long)r.addr, r.len);
    CHECK(run, id < HOST_RIDS, "ARID %u", id);
    std::deque<int>& q = by_id[id % HOST_RIDS];
    if (r.client == DMA) {
      CHECK(run, id >= CTRL_RIDS, "data read on reserved ID %u", id);
      CHECK(run, q.size() <= 1, "data read on ID %u with %zu reads open", id, q.size());
      if (!q.empty()) CHECK(run, reads[size_t(q.front())].client == DMA, "data read queued behind a control read");
    } else {
      CHECK(run, q.empty(), "%s read placed behind another read on ID %u", CLIENT_NAME[r.client], id);
    }
    r.id = id % HOST_RIDS;
    r.ready_at = run.cycle + run.range(uint64_t(min_latency), uint64_t(max_latency));
    q.push_back(i);
    run.progress();
  }

  void on_r() {
    Read& r = reads[size_t(r_on_bus)];
    r.sent_cycle[r.sent] = run.cycle;
    r.sent++;
    if (r.sent > r.len) by_id[r.id].pop_front();
    r_on_bus = -1;
    run.progress();
  }

  void on_beat(int c, const Bits& b) {
    ClientModel& m = cm[size_t(c)];
    unsigned bctx = unsigned(b.get(L_BEAT, "ctx"));
    auto it = m.open.find(bctx);
    if (it == m.open.end()) {
      run.error("%s got a beat with ctx %x, which it has no read for", CLIENT_NAME[c], bctx);
      return;
    }
    Read& r = reads[size_t(it->second)];
    CHECK(run, r.taken < r.sent, "%s beat %u of ctx %x delivered before the host sent it", CLIENT_NAME[c], r.taken,
          bctx);
    for (int q = 0; q < 4; q++) {
      if (b.get(64 * q + L_BEAT.at("data").first, 64) != beat_word(r.addr, r.taken, q)) {
        run.error("%s beat %u of ctx %x: data word %d wrong", CLIENT_NAME[c], r.taken, bctx, q);
        break;
      }
    }
    CHECK(run, b.get(L_BEAT, "last") == (r.taken == r.len), "%s beat %u of ctx %x: last wrong", CLIENT_NAME[c],
          r.taken, bctx);
    int resp = r.bad_beat >= 0 && int(r.taken) >= r.bad_beat ? r.error : HRESP_OK;
    CHECK(run, int(b.get(L_BEAT, "resp")) == resp, "%s beat %u of ctx %x: resp %d, expected %d", CLIENT_NAME[c],
          r.taken, bctx, int(b.get(L_BEAT, "resp")), resp);
    // A client that has always been ready gets each beat two cycles after R, whatever the others do
    if (m.always_ready) {
      uint64_t lag = run.cycle - r.sent_cycle[r.taken];
      CHECK(run, lag == 2, "%s beat reached the client %llu cycles after R", CLIENT_NAME[c],
            (unsigned long long)lag);
    }
    r.taken++;
    m.held_beats--;
    m.beats_taken++;
    if (run.cycle > window_from && run.cycle <= window_to) m.window_beats++;
    if (r.taken > r.len) {
      r.done = run.cycle;
      m.open.erase(it);
      m.outstanding--;
    }
    run.progress();
  }

  bool all_done() const {
    for (const auto& m : cm)
      if (m.valid || m.outstanding || (m.enabled && m.total != 0)) return false;
    return writes_done();
  }

  void run_until_done(uint64_t limit) {
    while (!all_done()) {
      if (run.cycle > limit) {
        run.error("reads still open at cycle %llu", (unsigned long long)run.cycle);
        run.finish();
      }
      step();
    }
    for (int i = 0; i < 8; i++) step();
    CHECK(run, dut->idle_o && !dut->busy_o, "not idle after every read was taken");
    CHECK(run, stray_events == strays_sent, "%llu stray beats sent, %llu stray events",
          (unsigned long long)strays_sent, (unsigned long long)stray_events);
  }

  // Hard reset mid-traffic. The host side is reset too, so its reads are dropped, and the clients
  // start afresh.
  void hard_reset() {
    for (auto& m : cm) {
      m.valid = false;
      m.pending = -1;
      m.open.clear();
      m.outstanding = m.held_beats = 0;
    }
    granted.clear();
    for (auto& q : by_id) q.clear();
    r_on_bus = stray_id = -1;
    strays_sent = stray_events = 0;
    reset();
    reset_done = run.cycle;
  }

  void run_for(uint64_t cycles) {
    uint64_t end = run.cycle + cycles;
    while (run.cycle < end) step();
  }
};

// ------------------------------------------------------------------
// Tests
// ------------------------------------------------------------------
static void test_basic(Bench& b) {
  for (int c = 0; c < CLIENTS; c++) {
    b.cm[size_t(c)].enabled = true;
    b.cm[size_t(c)].total = 100;
  }
  b.run_until_done(200000);
}

// Data reads alone: one beat a cycle, and each beat two cycles after R
static void test_full_rate(Bench& b) {
  ClientModel& d = b.cm[DMA];
  d.enabled = true;
  d.total = -1;
  d.req_percent = 100;
  d.min_len = d.max_len = 15;
  b.min_latency = 200;
  b.max_latency = 1000;
  b.window_from = 3000;
  b.window_to = 13000;
  b.run_for(13000);
  double rate = double(d.window_beats) / double(b.window_to - b.window_from);
  b.run.note("data beats per cycle %.3f", rate);
  CHECK(b.run, rate >= 0.95, "data beats per cycle %.3f, below 0.95", rate);
  d.total = 0;
  b.run_until_done(40000);
}

// One client stops taking beats for 7,000 cycles while the others go on
static void test_stall(Bench& b, int stalled) {
  for (int c = 0; c < CLIENTS; c++) {
    ClientModel& m = b.cm[size_t(c)];
    m.enabled = true;
    m.total = -1;
    m.req_percent = c == stalled ? 100 : 30;
    m.one_at_a_time = c != DMA && c != stalled;
  }
  b.cm[DMA].min_len = b.cm[DMA].max_len = 15;
  b.cm[DMA].req_percent = 100;
  b.cm[size_t(stalled)].min_len = 15;
  b.cm[size_t(stalled)].stall_from = 2000;
  b.cm[size_t(stalled)].stall_to = 9000;
  b.min_latency = 200;
  b.max_latency = 1000;
  b.window_from = 5000;
  b.window_to = 9000;
  b.run_for(9000);

  for (int c = 0; c < CLIENTS; c++) {
    if (c == stalled || c == DMA) continue;
    CHECK(b.run, b.cm[size_t(c)].window_beats > 0, "%s took no beats while %s stalled", CLIENT_NAME[c],
          CLIENT_NAME[stalled]);
  }
  if (stalled != DMA) {
    double rate = double(b.cm[DMA].window_beats) / double(b.window_to - b.window_from);
    b.run.note("data beats per cycle while %s stalled %.3f", CLIENT_NAME[stalled], rate);
    CHECK(b.run, rate >= 0.9, "data beats per cycle %.3f while %s stalled, below 0.9", rate, CLIENT_NAME[stalled]);
  }
  for (auto& m : b.cm) m.total = 0;
  b.run_until_done(60000);
}

// A clear between two bursts of traffic, and requests from the first cycle after it
static void test_clear(Bench& b) {
  for (int round = 0; round < 3; round++) {
    for (int c = 0; c < CLIENTS; c++) {
      ClientModel& m = b.cm[size_t(c)];
      m.enabled = true;
      m.total = 60;
      m.req_percent = 100;
      m.ready_percent = 60;
    }
    b.run_until_done(200000);
    b.clear_now = true;
    b.step();
  }
}

// A stray beat taken in the cycle before a clear, in the clear cycle and in the cycle after it.
// Each is dropped with one event, and reads run again after.
static void test_clear_stray(Bench& b) {
  for (int offset = -1; offset <= 1; offset++) {
    for (int c = 0; c < CLIENTS; c++) {
      b.cm[size_t(c)].enabled = true;
      b.cm[size_t(c)].total = 20;
    }
    b.run_until_done(200000);
    for (int i = 0; i < 2; i++) {
      bool stray = i == (offset < 0 ? 0 : offset);
      b.clear_now = i == (offset < 0 ? 1 : 0);
      if (stray) {
        b.stray_id = int(b.run.range(0, HOST_RIDS - 1));
        b.dut->m_host_rvalid_i = 1;
        b.dut->m_host_rid_i = uint8_t(b.stray_id);
        b.dut->m_host_rlast_i = 1;
        b.dut->m_host_rresp_i = AXI_OKAY;
        b.dut->m_host_ruser_i = 0;
      }
      b.step();
    }
    b.run_for(4);
    CHECK(b.run, b.stray_events == b.strays_sent, "stray beat %d cycles from the clear: %llu sent, %llu events",
          offset, (unsigned long long)b.strays_sent, (unsigned long long)b.stray_events);
  }
  for (auto& m : b.cm) m.total = 40;
  b.run_until_done(200000);
}

// Stray R beats and B responses taken while ret_i is high and the unit has no clock, each of
// which must raise evt_stray_o in its own cycle. Reads and writes run before and after.
static void test_stop_stray(Bench& b) {
  for (int round = 0; round < 2; round++) {
    for (int c = 0; c < CLIENTS; c++) {
      b.cm[size_t(c)].enabled = true;
      b.cm[size_t(c)].total = 30;
    }
    for (int c = 0; c < WRITERS; c++) {
      b.wm[size_t(c)].total = 20;
      b.wm[size_t(c)].max_len = c == W_DMA ? 7 : 0;
    }
    b.run_until_done(200000);
    CHECK(b.run, b.dut->idle_o && !b.dut->busy_o, "not idle before the stop");

    b.stopped = true;
    for (int i = 0; i < 40; i++) {
      b.run_for(b.run.range(0, 3));
      uint64_t sent = b.strays_sent;
      if (b.run.chance(50)) {
        b.stray_id = int(b.run.range(0, HOST_RIDS - 1));
        b.dut->m_host_rvalid_i = 1;
        b.dut->m_host_rid_i = uint8_t(b.stray_id);
        b.dut->m_host_rlast_i = b.run.chance(50);
        b.dut->m_host_rresp_i = uint8_t(b.run.range(0, 3));
        b.dut->m_host_ruser_i = b.run.chance(50);
      } else {
        b.stray_b_id = int(b.run.range(0, HOST_RIDS - 1));
      }
      b.step();
      CHECK(b.run, b.strays_sent == sent + 1, "stray %d not taken while stopped", i);
      CHECK(b.run, b.stray_events == b.strays_sent, "stray %d while stopped: %llu sent, %llu events", i,
            (unsigned long long)b.strays_sent, (unsigned long long)b.stray_events);
    }
    b.stopped = false;
    b.run_for(4);
    CHECK(b.run, b.stray_events == b.strays_sent, "after the stop: %llu strays sent, %llu events",
          (unsigned long long)b.strays_sent, (unsigned long long)b.stray_events);
  }
}

// rst_ni with reads out and beats waiting in every buffer, then requests from the first cycle
// after it
static void test_hard_reset(Bench& b) {
  b.min_latency = 20;
  b.max_latency = 400;
  for (int round = 0; round < 3; round++) {
    for (int c = 0; c < CLIENTS; c++) {
      ClientModel& m = b.cm[size_t(c)];
      m.enabled = true;
      m.total = -1;
      m.req_percent = 100;
      m.ready_percent = 30;
    }
    b.run_for(b.run.range(500, 3000));
    CHECK(b.run, !b.dut->idle_o, "idle before the reset, so the reset tests nothing");
    b.hard_reset();
  }
  for (auto& m : b.cm) m.total = 40;
  b.run_until_done(200000);
}

static void test_random(Bench& b) {
  b.min_latency = 5;
  b.max_latency = 1000;
  b.error_percent = 5;
  b.stray_percent = 2;
  b.arready_percent = 70;
  b.beat_gap_percent = 10;
  for (int c = 0; c < CLIENTS; c++) {
    ClientModel& m = b.cm[size_t(c)];
    m.enabled = true;
    m.total = c == DMA ? 1500 : 400;
    m.req_percent = int(b.run.range(10, 100));
    m.ready_percent = int(b.run.range(30, 100));
    m.stall_from = b.run.range(1000, 20000);
    m.stall_to = m.stall_from + b.run.range(0, 4000);
  }
  b.run_until_done(400000);
  b.run.note("%llu stray beats", (unsigned long long)b.strays_sent);
  CHECK(b.run, b.strays_sent > 0, "no stray beat was sent");
}

// Stray beats on IDs whose reads are granted and presented on AR but not yet taken by the host,
// with AR held back in most cycles. Each must raise evt_stray_o once and reach no client.
static void test_ar_stray(Bench& b) {
  b.min_latency = 5;
  b.max_latency = 200;
  b.arready_percent = 30;
  b.ar_stray_percent = 20;
  for (int c = 0; c < CLIENTS; c++) {
    ClientModel& m = b.cm[size_t(c)];
    m.enabled = true;
    m.total = c == DMA ? 600 : 200;
    m.req_percent = int(b.run.range(30, 100));
    m.ready_percent = int(b.run.range(50, 100));
  }
  b.run_until_done(400000);
  b.run.note("%llu stray beats", (unsigned long long)b.strays_sent);
  CHECK(b.run, b.strays_sent > 0, "no stray beat was sent");
}

// Writes from all three clients with random AWREADY and WREADY. The order checker bound into
// tn_hif checks AW and W order against acceptance order as well.
static void setup_writes(Bench& b) {
  for (int c = 0; c < WRITERS; c++) {
    WriterModel& m = b.wm[size_t(c)];
    m.total = c == W_DMA ? 600 : 300;
    m.max_len = c == W_DMA ? 7 : 0;
    m.req_percent = int(b.run.range(20, 100));
    m.beat_percent = int(b.run.range(50, 100));
  }
  b.wready_percent = 70;
}

static void test_writes(Bench& b) {
  setup_writes(b);
  b.awready_percent = 60;
  b.run_until_done(200000);
  b.run.note("%llu writes, %llu W beats before their AW was taken", (unsigned long long)b.writes.size(),
             (unsigned long long)b.early_w_beats);
}

// A host that holds AWREADY low until it sees WVALID, which AXI allows. The block must present W
// for the burst whose AW is waiting, or nothing moves.
static void test_aw_waits_w(Bench& b) {
  setup_writes(b);
  b.aw_waits_w = true;
  b.awready_percent = 50;
  b.run_until_done(200000);
  b.run.note("%llu writes, %llu W beats before their AW was taken, %llu cycles with W a burst ahead",
             (unsigned long long)b.writes.size(), (unsigned long long)b.early_w_beats,
             (unsigned long long)b.w_ahead_cycles);
  CHECK(b.run, b.writes.size() == 1200, "%llu writes accepted, expected 1200", (unsigned long long)b.writes.size());
  CHECK(b.run, b.early_w_beats > 0, "no W beat was taken before its AW");
  CHECK(b.run, b.w_ahead_cycles > 0, "W never finished a burst ahead of its AW");
}

int main(int argc, char** argv) {
  Run run;
  run.test = "basic";
  parse_args(run, argc, argv);
  run.watchdog = 10000;
  Bench b(run, argc, argv);
  const std::string& t = run.test;
  if (t == "basic") {
    test_basic(b);
  } else if (t == "full_rate") {
    test_full_rate(b);
  } else if (t == "dma_stall") {
    test_stall(b, DMA);
  } else if (t == "sqf_stall") {
    test_stall(b, SQF);
  } else if (t == "prp_stall") {
    test_stall(b, PRP);
  } else if (t == "clear") {
    test_clear(b);
  } else if (t == "clear_stray") {
    test_clear_stray(b);
  } else if (t == "ar_stray") {
    test_ar_stray(b);
  } else if (t == "stop_stray") {
    test_stop_stray(b);
  } else if (t == "hard_reset") {
    test_hard_reset(b);
  } else if (t == "random") {
    test_random(b);
  } else if (t == "writes") {
    test_writes(b);
  } else if (t == "aw_waits_w") {
    test_aw_waits_w(b);
  } else if (t == "random_gated") {
    b.gate = true;
    test_random(b);
    CHECK(run, b.gated_cycles > 0, "the clock was never gated");
  } else {
    run.error("unknown test %s", t.c_str());
  }
  run.finish();
}
