// tn_cq unit testbench
#include <algorithm>
#include <set>

#include "Vtn_cq.h"
#include "tb.h"

constexpr int NQ = 129;
constexpr int NUM_TAGS = 1024;

static const Layout L_CPL{{"tag", 10}, {"status", 15}, {"dw0", 32}};
static const Layout L_CINFO{{"tag", 10}, {"sqid", 8}, {"cqid", 8}, {"cid", 16}, {"seq", 16}};
static const Layout L_CQP{{"cqid", 8}, {"drain", 1}};
static const Layout L_CQP_RSP{{"cqid", 8}, {"ok", 1}, {"addr", 64}, {"phase", 1}, {"vector", 8}, {"ien", 1}};
static const Layout L_SQH{{"sqid", 8}, {"dec", 1}};
static const Layout L_SQH_RSP{{"sqid", 8}, {"head", 16}};
static const Layout L_HWR{{"addr", 64}, {"len", 4}};
static const Layout L_HWRB{{"data", 256}, {"strb", 32}, {"last", 1}};

enum State { FREE, ALLOCATED, QUEUED, ACCEPTED, WRITTEN, DROPPED };

struct Cmd {
  State state = FREE;
  unsigned sqid = 0, cqid = 0, cid = 0, seq = 0;
  uint64_t cinfo_cycle = 0, accept_cycle = 0;
  Status status;
  uint32_t dw0 = 0;
};

// The CQ side of tn_qtab and the host behind it
struct HostCq {
  bool used = false;
  uint64_t base = 0;
  uint32_t size = 0;  // entries minus one
  unsigned vector = 0;
  bool ien = false;
  uint32_t head = 0, tail = 0;
  bool phase = true, waiting = false;
  std::vector<int> slot_written;  // 1 once the CQE in the slot is written this round
  uint32_t consumed = 0;          // host has read the entries before this one
  uint32_t entries() const { return size + 1; }
  uint32_t used_entries() const { return (tail + entries() - head) % entries(); }
};

struct OkPost {
  uint64_t addr;
  bool phase;
  unsigned vector;
  bool ien;
  uint32_t slot;
};

struct Bench {
  Run& run;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtn_cq> dut;

  Cmd cmd[NUM_TAGS];
  HostCq cq[NQ];
  uint32_t sq_head[NQ] = {};
  std::vector<std::pair<uint64_t, uint32_t>> sq_head_history[NQ];  // cycle, head returned
  std::deque<OkPost> ok_posts[NQ];

  // Channel state
  std::deque<unsigned> cpl_queue;
  bool cpl_presenting = false;
  unsigned cpl_tag = 0;
  std::deque<std::pair<unsigned, uint64_t>> cinfo_queue;  // tag, cycle it may go out
  struct CqpRsp {
    uint64_t due;
    Bits bits;
  };
  std::deque<CqpRsp> cqp_rsp;
  std::deque<std::pair<uint64_t, Bits>> sqh_rsp;
  // A drain event leaves the queue table after the responses to posts it received earlier
  std::deque<std::pair<unsigned, uint64_t>> drain_queue;  // CQ, posts answered before it
  uint64_t posts_taken = 0, posts_answered = 0;
  struct Write {
    uint64_t addr;
    unsigned len;
    int cq;
    OkPost post;
    Bits beat{L_HWRB.width};
  };
  std::deque<Write> writes;  // accepted requests waiting for their beat

  bool cpl_en = true, ret = false;
  bool hwr_valid_before = false, irq_valid_before = false;

  int cpl_percent = 70, cqp_ready_percent = 80, sqh_ready_percent = 80, hwr_ready_percent = 80;
  int hwrb_ready_percent = 80, tag_free_ready_percent = 80, irq_ready_percent = 80;
  int drain_valid_percent = 80;
  int max_rsp_latency = 4;
  bool check_order = false;
  // With gate set the bench clocks the unit only as tn_top does: after a cycle with
  // busy_o or one of the unit's input valids high
  bool gate = false;

  // Results
  unsigned accepted[NQ] = {}, written_sq[NQ] = {}, dec_count[NQ] = {};
  unsigned written_cq[NQ] = {}, accepted_cq[NQ] = {};
  std::vector<unsigned> write_cqs;  // CQ of every CQE written, in write order
  unsigned expected_irq[256] = {};
  std::vector<unsigned> write_order[NQ];  // tags per CQ in CQE order
  std::vector<unsigned> accept_order[NQ];
  unsigned cqes = 0, parks = 0, drains = 0, frees = 0, irqs = 0;

  Bench(Run& r, int argc, char** argv) : run(r) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_cq>(ctx.get());
    reset();
  }

  void drive_idle() {
    dut->clr_i = 0;
    dut->ret_i = 0;
    dut->cpl_en_i = 1;
    dut->cpl_valid_i = 0;
    dut->cinfo_valid_i = 0;
    dut->cqp_ready_i = 0;
    dut->cqp_rsp_valid_i = 0;
    dut->sqh_ready_i = 0;
    dut->sqh_rsp_valid_i = 0;
    dut->drain_valid_i = 0;
    dut->hwr_ready_i = 0;
    dut->hwrb_ready_i = 0;
    dut->tag_free_ready_i = 0;
    dut->irq_ready_i = 0;
  }

  void reset() {
    drive_idle();
    pulse_reset(*dut);
  }

  // ----------------------------------------------------------------
  // Setup
  // ----------------------------------------------------------------
  void make_cq(unsigned c, uint32_t size, unsigned vector, bool ien) {
    HostCq& q = cq[c];
    q = HostCq();
    q.used = true;
    q.base = ((run.rand() & 0x00007fffffffffffull) & ~0xfffull) | (uint64_t(c) << 40);
    q.size = size;
    q.vector = vector;
    q.ien = ien;
    q.slot_written.assign(size + 1, 0);
  }

  int free_tag() {
    int start = int(run.rand() % NUM_TAGS);
    for (int i = 0; i < NUM_TAGS; i++) {
      int t = (start + i) % NUM_TAGS;
      if (cmd[t].state == FREE) return t;
    }
    return -1;
  }

  unsigned next_cid[NQ] = {};
  unsigned next_seq = 0;

  // A fetched command sends its completion info and may complete a few cycles later
  int fetch(unsigned sqid, unsigned cqid) {
    int t = free_tag();
    if (t < 0) return -1;
    Cmd& c = cmd[t];
    c = Cmd();
    c.state = ALLOCATED;
    c.sqid = sqid;
    c.cqid = cqid;
    c.cid = (next_cid[sqid]++) & 0xffff;
    c.seq = (next_seq++) & 0xffff;
    c.status = Status::from(run.chance(70) ? 0 : run.rand() & 0x7fff);
    c.dw0 = uint32_t(run.rand());
    cinfo_queue.push_back({unsigned(t), run.cycle});
    return t;
  }

  void complete(unsigned tag) {
    cmd[tag].state = QUEUED;
    cpl_queue.push_back(tag);
  }

  // ----------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------
  void drive_inputs() {
    dut->cpl_en_i = cpl_en;
    dut->ret_i = ret;

    // Completion info, one a cycle, no ready
    dut->cinfo_valid_i = 0;
    if (!cinfo_queue.empty() && cinfo_queue.front().second <= run.cycle) {
      unsigned t = cinfo_queue.front().first;
      Bits b(L_CINFO.width);
      b.set(L_CINFO, "tag", t);
      b.set(L_CINFO, "sqid", cmd[t].sqid);
      b.set(L_CINFO, "cqid", cmd[t].cqid);
      b.set(L_CINFO, "cid", cmd[t].cid);
      b.set(L_CINFO, "seq", cmd[t].seq);
      to_port(dut->cinfo_i, b);
      dut->cinfo_valid_i = 1;
    }

    // Completion requests, at least four cycles after their info
    if (!cpl_presenting && !cpl_queue.empty() && run.chance(cpl_percent)) {
      unsigned t = cpl_queue.front();
      if (cmd[t].cinfo_cycle && run.cycle >= cmd[t].cinfo_cycle + 4) {
        cpl_queue.pop_front();
        cpl_presenting = true;
        cpl_tag = t;
      }
    }
    dut->cpl_valid_i = cpl_presenting;
    if (cpl_presenting) {
      Bits b(L_CPL.width);
      b.set(L_CPL, "tag", cpl_tag);
      b.set(L_CPL, "status", cmd[cpl_tag].status.raw());
      b.set(L_CPL, "dw0", cmd[cpl_tag].dw0);
      to_port(dut->cpl_i, b);
    }

    // Responses of the queue table, in request order
    dut->cqp_rsp_valid_i = 0;
    if (!cqp_rsp.empty() && cqp_rsp.front().due <= run.cycle) {
      to_port(dut->cqp_rsp_i, cqp_rsp.front().bits);
      dut->cqp_rsp_valid_i = 1;
    }
    dut->sqh_rsp_valid_i = 0;
    if (!sqh_rsp.empty() && sqh_rsp.front().first <= run.cycle) {
      to_port(dut->sqh_rsp_i, sqh_rsp.front().second);
      dut->sqh_rsp_valid_i = 1;
    }
    dut->drain_valid_i = 0;
    if (!drain_queue.empty() && drain_queue.front().second <= posts_answered &&
        (drain_held || run.chance(drain_valid_percent))) {
      dut->drain_valid_i = 1;
      dut->drain_qid_i = uint8_t(drain_queue.front().first);
    }

    dut->cqp_ready_i = run.chance(cqp_ready_percent);
    dut->sqh_ready_i = run.chance(sqh_ready_percent);
    // Like tn_hif, the next write request waits for the beat of the one before
    dut->hwr_ready_i = writes.empty() && run.chance(hwr_ready_percent);
    dut->hwrb_ready_i = !writes.empty() && run.chance(hwrb_ready_percent);
    dut->tag_free_ready_i = run.chance(tag_free_ready_percent);
    dut->irq_ready_i = run.chance(irq_ready_percent);
  }

  bool drain_held = false;

  void step() {
    drive_inputs();
    dut->clk_i = 0;
    dut->eval();

    bool cpl_fire = dut->cpl_valid_i && dut->cpl_ready_o;
    bool cinfo_fire = dut->cinfo_valid_i;
    bool cqp_fire = dut->cqp_valid_o && dut->cqp_ready_i;
    bool cqp_rsp_fire = dut->cqp_rsp_valid_i;
    bool sqh_fire = dut->sqh_valid_o && dut->sqh_ready_i;
    bool sqh_rsp_fire = dut->sqh_rsp_valid_i;
    bool drain_fire = dut->drain_valid_i && dut->drain_ready_o;
    bool hwr_fire = dut->hwr_valid_o && dut->hwr_ready_i;
    bool hwrb_fire = dut->hwrb_valid_o && dut->hwrb_ready_i;
    bool free_fire = dut->tag_free_valid_o && dut->tag_free_ready_i;
    bool irq_fire = dut->irq_valid_o && dut->irq_ready_i;
    Bits cqp = from_port(dut->cqp_o, L_CQP.width);
    Bits sqh = from_port(dut->sqh_o, L_SQH.width);
    Bits hwr = from_port(dut->hwr_o, L_HWR.width);
    Bits hwrb = from_port(dut->hwrb_o, L_HWRB.width);
    unsigned free_tag_out = dut->tag_free_o;
    unsigned irq_vec = dut->irq_o;

    // A unit presenting a valid is busy, or a gated clock would leave the valid stuck
    bool presenting_valid = dut->cqp_valid_o || dut->sqh_valid_o || dut->hwr_valid_o || dut->hwrb_valid_o ||
                            dut->tag_free_valid_o || dut->irq_valid_o;
    CHECK(run, !presenting_valid || dut->busy_o, "an output valid is high while busy_o is low");

    // Nothing new is written once completions are disabled
    if (!cpl_en) {
      CHECK(run, !dut->hwr_valid_o || hwr_valid_before, "CQE write raised while cpl_en_i is low");
      CHECK(run, !dut->irq_valid_o || irq_valid_before, "irq raised while cpl_en_i is low");
    }
    if (dut->hwr_valid_o && writes.empty())
      CHECK(run, dut->hwrb_valid_o, "CQE write request raised without its beat");
    hwr_valid_before = dut->hwr_valid_o && !hwr_fire;
    irq_valid_before = dut->irq_valid_o && !irq_fire;
    drain_held = dut->drain_valid_i && !drain_fire;

    bool wake = dut->clr_i || dut->cpl_valid_i || dut->cinfo_valid_i || dut->cqp_rsp_valid_i ||
                dut->sqh_rsp_valid_i || dut->drain_valid_i;
    if (!gate || dut->busy_o || wake) {
      dut->clk_i = 1;
      dut->eval();
    }
    run.cycle++;

    if (cinfo_fire) {
      cmd[cinfo_queue.front().first].cinfo_cycle = run.cycle;
      cinfo_queue.pop_front();
    }
    if (cpl_fire) on_cpl();
    if (cqp_rsp_fire) {
      cqp_rsp.pop_front();
      posts_answered++;
    }
    if (sqh_rsp_fire) sqh_rsp.pop_front();
    if (cqp_fire) on_cqp(cqp);
    if (sqh_fire) on_sqh(sqh);
    if (drain_fire) {
      drain_queue.pop_front();
      drains++;
      run.progress();
    }
    if (hwr_fire) on_hwr(hwr, hwrb);
    if (hwrb_fire) on_hwrb(hwrb);
    if (free_fire) on_free(free_tag_out);
    if (irq_fire) on_irq(irq_vec);

    if (ctx->gotFinish()) {
      run.error("simulation stopped (assertion)");
      run.finish();
    }
    if (run.cycle - run.last_progress == run.watchdog)
      run.note("stalled: cpl %zu%s cinfo %zu cqp_rsp %zu sqh_rsp %zu drain %zu writes %zu, unit valids cqp %d sqh %d "
               "hwr %d free %d irq %d",
               cpl_queue.size(), cpl_presenting ? " presenting" : "", cinfo_queue.size(), cqp_rsp.size(),
               sqh_rsp.size(), drain_queue.size(), writes.size(), dut->cqp_valid_o, dut->sqh_valid_o,
               dut->hwr_valid_o, dut->tag_free_valid_o, dut->irq_valid_o);
    run.check_watchdog();
  }

  void on_cpl() {
    Cmd& c = cmd[cpl_tag];
    cpl_presenting = false;
    run.progress();
    c.accept_cycle = run.cycle;
    if (!cpl_en) {
      c.state = DROPPED;
      return;
    }
    c.state = ACCEPTED;
    accepted[c.sqid]++;
    accepted_cq[c.cqid]++;
    accept_order[c.cqid].push_back(cpl_tag);
  }

  // The queue table's CQ post, full check and tail advance in one step
  void on_cqp(const Bits& b) {
    run.progress();
    unsigned c = unsigned(b.get(L_CQP, "cqid"));
    Bits r(L_CQP_RSP.width);
    r.set(L_CQP_RSP, "cqid", c);
    if (c >= unsigned(NQ) || !cq[c].used) {
      run.error("post to CQ %u that the test never made", c);
      return;
    }
    HostCq& q = cq[c];
    posts_taken++;
    bool ok = q.used_entries() < q.size;
    r.set(L_CQP_RSP, "ok", ok);
    if (ok) {
      OkPost p{q.base + uint64_t(q.tail) * 16, q.phase, q.vector, q.ien, q.tail};
      r.set(L_CQP_RSP, "addr", p.addr);
      r.set(L_CQP_RSP, "phase", p.phase);
      r.set(L_CQP_RSP, "vector", p.vector);
      r.set(L_CQP_RSP, "ien", p.ien);
      ok_posts[c].push_back(p);
      q.slot_written[q.tail] = 0;
      q.tail = (q.tail + 1) % q.entries();
      if (q.tail == 0) q.phase = !q.phase;
    } else {
      // Garbage in the fields a full answer does not define
      r.set(L_CQP_RSP, "addr", run.rand());
      r.set(L_CQP_RSP, "phase", run.rand() & 1);
      r.set(L_CQP_RSP, "vector", run.rand() & 0xff);
      r.set(L_CQP_RSP, "ien", run.rand() & 1);
      q.waiting = true;
      parks++;
    }
    if (getenv("TB_TRACE"))
      run.note("post CQ %u drain %d: ok %d tail now %u head %u", c, int(b.get(L_CQP, "drain")), ok, q.tail, q.head);
    uint64_t due = run.cycle + run.range(0, uint64_t(max_rsp_latency));
    if (!cqp_rsp.empty()) due = std::max(due, cqp_rsp.back().due);
    cqp_rsp.push_back({due, r});
  }

  void on_sqh(const Bits& b) {
    run.progress();
    unsigned s = unsigned(b.get(L_SQH, "sqid"));
    bool dec = b.get(L_SQH, "dec");
    if (s >= unsigned(NQ)) {
      run.error("sqh for SQ %u", s);
      return;
    }
    if (dec) {
      dec_count[s]++;
      CHECK(run, dec_count[s] <= accepted[s], "SQ %u: %u outstanding decrements for %u completions", s,
            dec_count[s], accepted[s]);
      return;
    }
    Bits r(L_SQH_RSP.width);
    r.set(L_SQH_RSP, "sqid", s);
    r.set(L_SQH_RSP, "head", sq_head[s]);
    uint64_t due = run.cycle + run.range(0, uint64_t(max_rsp_latency));
    if (!sqh_rsp.empty()) due = std::max(due, sqh_rsp.back().first);
    sqh_rsp.push_back({due, r});
    sq_head_history[s].push_back({run.cycle, sq_head[s]});
  }

  // The beat is on the bus with its request, so the CQE is checked when the request is taken
  void on_hwr(const Bits& b, const Bits& beat) {
    run.progress();
    Write w{};
    w.addr = b.get(L_HWR, "addr");
    w.len = unsigned(b.get(L_HWR, "len"));
    w.cq = -1;
    w.beat = beat;
    writes.push_back(w);
    CHECK(run, w.len == 0, "CQE write of %u beats", w.len + 1);
    CHECK(run, (w.addr & 15) == 0, "CQE write at %llx is not 16-byte aligned", (unsigned long long)w.addr);
    for (int c = 0; c < NQ && w.cq < 0; c++) {
      if (!cq[c].used) continue;
      for (auto it = ok_posts[c].begin(); it != ok_posts[c].end(); ++it) {
        if (it->addr == w.addr) {
          w.cq = c;
          w.post = *it;
          ok_posts[c].erase(it);
          break;
        }
      }
    }
    if (w.cq < 0) {
      run.error("CQE write at %llx with no successful post for it", (unsigned long long)w.addr);
      return;
    }

    unsigned lane = unsigned(w.addr & 31);
    uint64_t strb = beat.get(L_HWRB, "strb");
    CHECK(run, beat.get(L_HWRB, "last"), "CQE beat without last");
    CHECK(run, strb == (0xffffull << lane), "CQE strobes %08llx at lane %u", (unsigned long long)strb, lane);
    int data_lsb = L_HWRB.at("data").first;
    uint32_t dw[4];
    for (int i = 0; i < 4; i++) dw[i] = uint32_t(beat.get(data_lsb + 8 * int(lane) + 32 * i, 32));
    unsigned sqid = dw[2] >> 16, sqhd = dw[2] & 0xffff, cid = dw[3] & 0xffff, phase = (dw[3] >> 16) & 1;
    Status st = Status::from(dw[3] >> 17);

    int tag = -1;
    for (int t = 0; t < NUM_TAGS; t++)
      if (cmd[t].state == ACCEPTED && cmd[t].sqid == sqid && cmd[t].cid == cid) tag = t;
    if (tag < 0) {
      run.error("CQE SQID %u CID %04x matches no accepted completion", sqid, cid);
      return;
    }
    Cmd& c = cmd[tag];
    cqes++;
    if (getenv("TB_TRACE")) run.note("CQE CQ %d slot %u tag %d", w.cq, w.post.slot, tag);
    CHECK(run, unsigned(w.cq) == c.cqid, "tag %d: CQE on CQ %d, bound to CQ %u", tag, w.cq, c.cqid);
    CHECK(run, dw[0] == c.dw0, "tag %d: DW0 %08x expected %08x", tag, dw[0], c.dw0);
    CHECK(run, dw[1] == 0, "tag %d: DW1 %08x expected 0", tag, dw[1]);
    CHECK(run, phase == unsigned(w.post.phase), "tag %d: phase %u expected %d", tag, phase, w.post.phase);
    CHECK(run, st.raw() == c.status.raw(), "tag %d: status %04llx expected %04llx", tag,
          (unsigned long long)st.raw(), (unsigned long long)c.status.raw());
    bool head_ok = false;
    for (auto& h : sq_head_history[sqid])
      if (h.first >= c.accept_cycle && h.second == sqhd) head_ok = true;
    CHECK(run, head_ok, "tag %d: SQHD %u was not read for SQ %u after the completion arrived", tag, sqhd, sqid);

    c.state = WRITTEN;
    written_sq[sqid]++;
    written_cq[w.cq]++;
    write_order[w.cq].push_back(unsigned(tag));
    write_cqs.push_back(unsigned(w.cq));
    if (check_order) {
      size_t k = write_order[w.cq].size() - 1;
      CHECK(run, k < accept_order[w.cq].size() && accept_order[w.cq][k] == unsigned(tag),
            "CQ %d: CQE %zu is tag %d, expected tag %u in completion order", w.cq, k, tag,
            k < accept_order[w.cq].size() ? accept_order[w.cq][k] : 0u);
    }
    if (w.post.ien) expected_irq[w.post.vector]++;
    cq[w.cq].slot_written[w.post.slot] = 1;
  }

  void on_hwrb(const Bits& b) {
    run.progress();
    Write w = writes.front();
    writes.pop_front();
    CHECK(run, b.word == w.beat.word, "CQE beat changed between its request and its handshake");
  }

  void on_free(unsigned tag) {
    run.progress();
    frees++;
    if (tag >= unsigned(NUM_TAGS)) {
      run.error("tag_free %u out of range", tag);
      return;
    }
    CHECK(run, cmd[tag].state == WRITTEN, "tag %u freed in state %d (before its CQE write was taken)", tag,
          int(cmd[tag].state));
    if (cmd[tag].state == WRITTEN) cmd[tag].state = FREE;
  }

  void on_irq(unsigned vec) {
    run.progress();
    irqs++;
    CHECK(run, vec < 256 && expected_irq[vec] > 0, "irq for vector %u with no CQE written for it", vec);
    if (vec < 256 && expected_irq[vec] > 0) expected_irq[vec]--;
  }

  // ----------------------------------------------------------------
  // Host: reap written entries and ring head doorbells
  // ----------------------------------------------------------------
  void host_reap(unsigned c, bool all) {
    HostCq& q = cq[c];
    while (q.consumed != q.tail && q.slot_written[q.consumed]) {
      q.slot_written[q.consumed] = 0;
      q.consumed = (q.consumed + 1) % q.entries();
    }
    if (q.consumed == q.head) return;
    uint32_t avail = (q.consumed + q.entries() - q.head) % q.entries();
    uint32_t n = all ? avail : uint32_t(run.range(1, avail));
    q.head = (q.head + n) % q.entries();
    if (getenv("TB_TRACE")) run.note("head doorbell CQ %u head %u waiting %d", c, q.head, q.waiting);
    if (q.waiting) {
      q.waiting = false;
      drain_queue.push_back({c, posts_taken});
    }
  }

  bool quiet() const {
    return cpl_queue.empty() && !cpl_presenting && cinfo_queue.empty() && cqp_rsp.empty() &&
           sqh_rsp.empty() && drain_queue.empty() && writes.empty();
  }

  unsigned parked_now(unsigned c) const { return accepted_cq[c] - written_cq[c]; }

  // Let the unit finish what it can without host action, then check its counters
  void settle(int cycles = 60) {
    int guard = 0;
    int calm = 0;
    while (calm < cycles) {
      step();
      bool outputs = dut->cqp_valid_o || dut->sqh_valid_o || dut->hwr_valid_o || dut->hwrb_valid_o ||
                     dut->tag_free_valid_o || dut->irq_valid_o;
      calm = (quiet() && !outputs) ? calm + 1 : 0;
      if (++guard > 200000) {
        run.error("settle: never quiet");
        run.finish();
      }
      if (quiet()) run.progress();
    }
    CHECK(run, dut->idle_o, "idle_o low with no completion in flight");
    CHECK(run, !dut->busy_o, "busy_o high with no completion in flight");
    unsigned total = 0;
    Bits parked = from_port(dut->cq_parked_o, NQ);
    for (int c = 0; c < NQ; c++) {
      if (!cpl_en) continue;
      unsigned p = parked_now(c);
      total += p;
      CHECK(run, parked.bit(c) == (p > 0), "cq_parked_o[%d] is %d with %u parked", c, parked.bit(c), p);
    }
    if (cpl_en)
      CHECK(run, dut->parked_count_o == total, "parked_count_o %u, expected %u", unsigned(dut->parked_count_o),
            total);
    for (int s = 0; s < NQ; s++)
      CHECK(run, dec_count[s] == written_sq[s], "SQ %d: %u outstanding decrements for %u CQEs", s, dec_count[s],
            written_sq[s]);
    for (int v = 0; v < 256; v++) CHECK(run, expected_irq[v] == 0, "vector %d: %u irq missing", v, expected_irq[v]);
  }

  // After a clear or a reset nothing of the old completions may appear
  void forget() {
    for (auto& c : cmd) c = Cmd();
    for (int c = 0; c < NQ; c++) {
      ok_posts[c].clear();
      accepted_cq[c] = written_cq[c] = 0;
      accept_order[c].clear();
      write_order[c].clear();
      cq[c].used = false;
    }
    for (int s = 0; s < NQ; s++) accepted[s] = written_sq[s] = dec_count[s] = 0;
    for (auto& v : expected_irq) v = 0;
    cpl_queue.clear();
    cinfo_queue.clear();
    cqp_rsp.clear();
    sqh_rsp.clear();
    drain_queue.clear();
    writes.clear();
    cpl_presenting = drain_held = hwr_valid_before = irq_valid_before = false;
  }

  void clear() {
    drive_idle();
    dut->cpl_en_i = cpl_en;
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
static void complete_all(Bench& b, const std::vector<int>& tags) {
  for (int t : tags)
    if (t >= 0) b.complete(unsigned(t));
}

static void test_basic(Bench& b) {
  b.make_cq(0, 31, 0, true);
  b.make_cq(1, 15, 1, true);
  b.make_cq(2, 15, 7, false);
  b.check_order = true;
  std::vector<int> tags;
  for (int i = 0; i < 12; i++) tags.push_back(b.fetch(unsigned(i % 3), unsigned(i % 3)));
  b.settle(10);
  complete_all(b, tags);
  b.settle();
  CHECK(b.run, b.cqes == 12, "CQEs %u expected 12", b.cqes);
  CHECK(b.run, b.frees == 12, "tags freed %u expected 12", b.frees);
  CHECK(b.run, b.irqs == 8, "irqs %u expected 8", b.irqs);

  // A high queue ID and a status with every bit set
  b.make_cq(NQ - 1, 3, NQ - 1, true);
  int t = b.fetch(NQ - 1, NQ - 1);
  b.cmd[t].status = Status::from(0x7fff);
  b.settle(10);
  b.complete(unsigned(t));
  b.settle();
}

static void test_phase_wrap(Bench& b) {
  b.make_cq(3, 3, 3, true);
  b.check_order = true;
  for (int round = 0; round < 6; round++) {
    std::vector<int> tags;
    for (int i = 0; i < 3; i++) {
      b.sq_head[5] = (b.sq_head[5] + 1) & 0xffff;
      tags.push_back(b.fetch(5, 3));
    }
    b.settle(10);
    complete_all(b, tags);
    b.settle();
    b.host_reap(3, true);
    b.settle();
  }
  CHECK(b.run, b.cqes == 18, "CQEs %u expected 18", b.cqes);
}

// A full CQ parks, the head doorbell drains in completion order
static void test_park_drain(Bench& b) {
  b.make_cq(1, 3, 1, true);
  b.make_cq(2, 31, 2, true);
  b.check_order = true;
  std::vector<int> tags;
  for (int i = 0; i < 10; i++) tags.push_back(b.fetch(1, 1));
  b.settle(10);
  complete_all(b, tags);
  b.settle();
  CHECK(b.run, b.cqes == 3, "CQEs %u expected 3 before the head doorbell", b.cqes);
  CHECK(b.run, b.dec_count[1] == 3, "outstanding decrements %u for 3 CQEs", b.dec_count[1]);

  // Other CQs keep going while CQ 1 is full
  std::vector<int> other;
  for (int i = 0; i < 6; i++) other.push_back(b.fetch(2, 2));
  b.settle(10);
  complete_all(b, other);
  b.settle();
  CHECK(b.run, b.cqes == 9, "CQ 2 blocked by the full CQ 1 (%u CQEs)", b.cqes);

  // Free one entry at a time
  for (int i = 0; i < 12 && b.written_cq[1] < 10; i++) {
    b.host_reap(1, false);
    b.settle();
  }
  CHECK(b.run, b.written_cq[1] == 10, "CQ 1 wrote %u of 10", b.written_cq[1]);
  CHECK(b.run, b.drains >= 3, "only %u drain events", b.drains);
}

// The one parked entry drains while a new completion for the same CQ arrives
static void test_drain_race(Bench& b) {
  b.make_cq(4, 1, 4, true);
  for (int delay = 0; delay < 14; delay++) {
    int first = b.fetch(9, 4);
    int parked = b.fetch(9, 4);
    int late = b.fetch(9, 4);
    b.settle(10);
    b.complete(unsigned(first));
    b.complete(unsigned(parked));
    b.settle();
    CHECK(b.run, b.parked_now(4) == 1, "delay %d: %u parked, expected 1", delay, b.parked_now(4));
    b.host_reap(4, true);
    for (int i = 0; i < delay; i++) b.step();
    b.complete(unsigned(late));
    for (int i = 0; i < 8 && b.written_cq[4] < unsigned(3 * (delay + 1)); i++) {
      b.settle();
      b.host_reap(4, true);
    }
    b.settle();
    CHECK(b.run, b.written_cq[4] == unsigned(3 * (delay + 1)), "delay %d: %u of %d written", delay,
          b.written_cq[4], 3 * (delay + 1));
  }
}

// Several drain-ready CQs share the drain picker fairly
static void test_drain_fair(Bench& b) {
  const unsigned cqs[] = {10, 20, 40, 90};
  b.check_order = true;
  std::vector<int> tags;
  for (unsigned c : cqs) {
    b.make_cq(c, 15, c, true);
    for (int i = 0; i < 25; i++) tags.push_back(b.fetch(c + 1, c));
  }
  b.settle(10);
  complete_all(b, tags);
  b.settle();
  for (unsigned c : cqs) CHECK(b.run, b.parked_now(c) == 10, "CQ %u: %u parked, expected 10", c, b.parked_now(c));

  // Free every CQ at once, then see how far the others are when the first list is empty
  for (unsigned c : cqs) b.host_reap(c, true);
  unsigned first_done = 0;
  for (int i = 0; i < 3000 && !first_done; i++) {
    b.step();
    for (unsigned c : cqs)
      if (b.written_cq[c] == 25) first_done = c;
  }
  CHECK(b.run, first_done != 0, "no CQ drained its parked list");
  for (unsigned c : cqs)
    CHECK(b.run, b.written_cq[c] >= 15 + 5, "CQ %u drained %u of 10 when CQ %u had drained all", c,
          b.written_cq[c] - 15, first_done);
  b.settle();
}

// Two CQs drain at once, and their CQEs interleave
static void test_drain_two_cqs(Bench& b) {
  const unsigned cqs[] = {1, 2};
  b.check_order = true;
  std::vector<int> tags;
  for (unsigned c : cqs) {
    b.make_cq(c, 31, c, true);
    for (int i = 0; i < 51; i++) tags.push_back(b.fetch(c + 10, c));
  }
  b.settle(10);
  complete_all(b, tags);
  b.settle();
  for (unsigned c : cqs) CHECK(b.run, b.parked_now(c) == 20, "CQ %u: %u parked, expected 20", c, b.parked_now(c));

  // The host frees both at once. Until one list is empty, neither CQ gets
  // more than two CQEs in a row.
  b.write_cqs.clear();
  for (unsigned c : cqs) b.host_reap(c, true);
  b.settle();
  CHECK(b.run, b.write_cqs.size() == 40, "%zu parked CQEs written, expected 40", b.write_cqs.size());
  unsigned drained[NQ] = {}, run_length = 0, longest = 0;
  for (size_t i = 0; i < b.write_cqs.size(); i++) {
    unsigned c = b.write_cqs[i];
    if (drained[cqs[0]] == 20 || drained[cqs[1]] == 20) break;
    drained[c]++;
    run_length = (i > 0 && b.write_cqs[i - 1] == c) ? run_length + 1 : 1;
    longest = std::max(longest, run_length);
  }
  CHECK(b.run, longest <= 2, "one CQ drained %u entries in a row while the other waited", longest);
  CHECK(b.run, drained[cqs[0]] >= 18 && drained[cqs[1]] >= 18,
        "CQ 1 drained %u and CQ 2 %u when the first list emptied", drained[cqs[0]], drained[cqs[1]]);
}

// Parked completions keep their tags and are counted until written
static void test_parked_tags(Bench& b) {
  b.make_cq(6, 2, 6, false);
  std::vector<int> tags;
  for (int i = 0; i < 40; i++) tags.push_back(b.fetch(unsigned(10 + i % 4), 6));
  b.settle(10);
  complete_all(b, tags);
  b.settle();
  CHECK(b.run, b.frees == 2, "tags freed %u with 2 CQEs written", b.frees);
  CHECK(b.run, b.dut->parked_count_o == 38, "parked_count_o %u expected 38", unsigned(b.dut->parked_count_o));
  for (int i = 0; i < 60 && b.written_cq[6] < 40; i++) {
    b.host_reap(6, b.run.chance(50));
    b.settle(20);
  }
  b.settle();
  CHECK(b.run, b.written_cq[6] == 40, "wrote %u of 40", b.written_cq[6]);
  CHECK(b.run, b.frees == 40, "tags freed %u of 40", b.frees);
}

// Parked completions survive RAM retention, which the instance enters while they wait
static void test_retention(Bench& b) {
  b.make_cq(2, 3, 2, true);
  b.check_order = true;
  std::vector<int> tags;
  for (int i = 0; i < 12; i++) tags.push_back(b.fetch(unsigned(20 + i % 3), 2));
  b.settle(10);
  complete_all(b, tags);
  b.settle();
  b.ret = true;
  for (int i = 0; i < 100; i++) b.step();
  b.ret = false;
  for (int i = 0; i < 2; i++) b.step();
  for (int i = 0; i < 20 && b.written_cq[2] < 12; i++) {
    b.host_reap(2, true);
    b.settle();
  }
  CHECK(b.run, b.written_cq[2] == 12, "wrote %u of 12 after retention", b.written_cq[2]);
}

// Completions disabled at the start of a reset, then a clear
static void test_cpl_disable(Bench& b) {
  b.make_cq(1, 3, 1, true);
  b.make_cq(2, 63, 2, true);
  std::vector<int> tags;
  for (int i = 0; i < 10; i++) tags.push_back(b.fetch(1, 1));
  for (int i = 0; i < 10; i++) tags.push_back(b.fetch(2, 2));
  b.settle(10);
  complete_all(b, tags);
  b.settle();

  b.cpl_en = false;
  std::vector<int> late;
  for (int i = 0; i < 8; i++) late.push_back(b.fetch(2, 2));
  b.settle(10);
  complete_all(b, late);
  b.host_reap(1, true);
  b.settle();
  for (int t : late) CHECK(b.run, b.cmd[t].state == DROPPED, "tag %d not taken while completions are off", t);

  b.clear();
  b.cpl_en = true;
  b.forget();
  b.make_cq(1, 7, 1, true);
  b.make_cq(2, 7, 2, true);
  for (int i = 0; i < 4; i++) b.step();
  CHECK(b.run, b.dut->parked_count_o == 0, "parked_count_o %u after clear", unsigned(b.dut->parked_count_o));
  Bits parked = from_port(b.dut->cq_parked_o, NQ);
  for (int c = 0; c < NQ; c++) CHECK(b.run, !parked.bit(c), "cq_parked_o[%d] set after clear", c);
  b.check_order = true;
  std::vector<int> again;
  for (int i = 0; i < 6; i++) again.push_back(b.fetch(1, 1));
  b.settle(10);
  complete_all(b, again);
  b.settle();
  CHECK(b.run, b.written_cq[1] == 6, "after clear: %u of 6 written", b.written_cq[1]);
}

// rst_ni in mid-traffic, then completion info in the first cycle after it
static void test_hard_reset(Bench& b) {
  b.make_cq(1, 3, 1, true);
  b.make_cq(2, 31, 2, true);
  std::vector<int> tags;
  for (int i = 0; i < 10; i++) tags.push_back(b.fetch(1, 1));
  for (int i = 0; i < 10; i++) tags.push_back(b.fetch(2, 2));
  for (int i = 0; i < 12; i++) b.step();
  complete_all(b, tags);
  for (int i = 0; i < 40; i++) b.step();
  b.reset();
  b.forget();
  b.make_cq(1, 7, 1, true);
  b.make_cq(3, 7, 3, true);
  b.check_order = true;
  std::vector<int> again;
  for (int i = 0; i < 6; i++) again.push_back(b.fetch(1, 1));
  for (int i = 0; i < 6; i++) again.push_back(b.fetch(4, 3));
  b.step();
  CHECK(b.run, b.dut->parked_count_o == 0, "parked_count_o %u after reset", unsigned(b.dut->parked_count_o));
  b.settle(10);
  complete_all(b, again);
  b.settle();
  CHECK(b.run, b.written_cq[1] + b.written_cq[3] == 12, "after reset: %u of 12 written",
        b.written_cq[1] + b.written_cq[3]);
}

static void test_random(Bench& b, int cycles, int queues) {
  queues = std::min(queues, NQ);
  // CQ 0 has two entries, so that something always parks
  for (int c = 0; c < queues; c++)
    b.make_cq(unsigned(c), c == 0 ? 1 : uint32_t(b.run.range(1, 12)), unsigned(b.run.range(0, 255)),
              b.run.chance(70));
  b.cpl_percent = int(b.run.range(30, 100));
  b.cqp_ready_percent = int(b.run.range(30, 100));
  b.sqh_ready_percent = int(b.run.range(30, 100));
  b.hwr_ready_percent = int(b.run.range(30, 100));
  b.hwrb_ready_percent = int(b.run.range(30, 100));
  b.tag_free_ready_percent = int(b.run.range(30, 100));
  b.irq_ready_percent = int(b.run.range(30, 100));
  b.max_rsp_latency = int(b.run.range(0, 8));
  std::vector<int> sq_to_cq(size_t(queues) * 2);
  for (auto& x : sq_to_cq) x = int(b.run.range(0, queues - 1));
  std::vector<int> fetched;

  for (int i = 0; i < cycles; i++) {
    if (b.run.chance(40)) {
      unsigned s = unsigned(b.run.range(0, sq_to_cq.size() - 1));
      int t = b.fetch(s % NQ, unsigned(sq_to_cq[s]));
      if (t >= 0) fetched.push_back(t);
    }
    if (b.run.chance(45) && !fetched.empty()) {
      size_t k = size_t(b.run.rand() % fetched.size());
      int t = fetched[k];
      if (b.cmd[t].cinfo_cycle) {
        b.complete(unsigned(t));
        fetched[k] = fetched.back();
        fetched.pop_back();
      }
    }
    if (b.run.chance(3)) {
      unsigned s = unsigned(b.run.range(0, queues * 2 - 1)) % NQ;
      b.sq_head[s] = (b.sq_head[s] + unsigned(b.run.range(1, 8))) & 0xffff;
    }
    if (b.run.chance(std::min(60, 2 * queues + 4))) b.host_reap(unsigned(b.run.range(0, queues - 1)), b.run.chance(30));
    b.step();
  }

  // Let everything drain
  for (int round = 0; round < 5000; round++) {
    for (int c = 0; c < queues; c++) b.host_reap(unsigned(c), true);
    for (int i = 0; i < 20; i++) b.step();
    for (int t = 0; t < NUM_TAGS; t++)
      if (b.cmd[t].state == ALLOCATED && b.cmd[t].cinfo_cycle) b.complete(unsigned(t));
    bool open = false;
    for (int t = 0; t < NUM_TAGS; t++) open |= b.cmd[t].state == ACCEPTED || b.cmd[t].state == QUEUED;
    if (!open && b.quiet()) break;
  }
  b.settle();
  Bits parked = from_port(b.dut->cq_parked_o, NQ);
  for (int c = 0; c < queues; c++)
    if (b.parked_now(unsigned(c)))
      b.run.note("CQ %d: %u parked (unit says %d), head %u tail %u consumed %u waiting %d", c, b.parked_now(unsigned(c)),
                 parked.bit(c), b.cq[c].head, b.cq[c].tail, b.cq[c].consumed, b.cq[c].waiting);
  for (int t = 0; t < NUM_TAGS; t++)
    CHECK(b.run, b.cmd[t].state == FREE || b.cmd[t].state == ALLOCATED, "tag %d left in state %d", t,
          int(b.cmd[t].state));
  b.run.note("CQEs %u parks %u drains %u irqs %u", b.cqes, b.parks, b.drains, b.irqs);
  CHECK(b.run, b.parks > 0 && b.cqes > 200, "random test did too little (%u CQEs, %u parks)", b.cqes, b.parks);
}

int main(int argc, char** argv) {
  Run run;
  run.test = "random";
  parse_args(run, argc, argv);
  run.watchdog = 3000;
  Bench b(run, argc, argv);
  const std::string& t = run.test;
  if (t == "basic") {
    test_basic(b);
  } else if (t == "phase_wrap") {
    test_phase_wrap(b);
  } else if (t == "park_drain") {
    test_park_drain(b);
  } else if (t == "drain_race") {
    test_drain_race(b);
  } else if (t == "drain_fair") {
    test_drain_fair(b);
  } else if (t == "drain_two_cqs") {
    test_drain_two_cqs(b);
  } else if (t == "parked_tags") {
    test_parked_tags(b);
  } else if (t == "retention") {
    test_retention(b);
  } else if (t == "hard_reset") {
    test_hard_reset(b);
  } else if (t == "cpl_disable") {
    test_cpl_disable(b);
  } else if (t == "random_few") {
    test_random(b, 30000, 4);
  } else if (t == "random_many") {
    test_random(b, 30000, 40);
  } else if (t == "random_gated") {
    b.gate = true;
    test_random(b, 30000, 8);

  } else {
    run.error("unknown test %s", t.c_str());
  }
  run.finish();
}
