// tn_regs unit testbench: the BAR0 doorbell path and the read-only APB globals
#include "Vtn_regs.h"
#include "tb.h"

constexpr int DB_FIFO_DEPTH = 4;
constexpr unsigned DB_BASE = 0x1000;
constexpr unsigned DB_STRIDE = 4;
constexpr unsigned QID_INVALID = 255;

// Firmware globals
constexpr unsigned APB_ID = 0x000;
constexpr unsigned APB_SGL_SUPPORT = 0x034;
constexpr unsigned APB_GLOBAL_WORDS = 14;
constexpr unsigned APB_UNMAPPED = 0x038;
constexpr uint32_t ID_VALUE = 0x544e0100;
constexpr uint32_t SGL_SUPPORT_VALUE = 0x00040002;

static const Layout L_DB{{"cq", 1}, {"qid", 8}, {"value", 16}};

struct Doorbell {
  unsigned index = 0;  // doorbell number from the BAR0 offset, 0 to 1023
  uint32_t data = 0;

  unsigned addr() const { return DB_BASE + index * DB_STRIDE; }
  // Even doorbells are SQ tails and odd ones CQ heads, and an index past QID
  // 255 is sent as the queue that never exists
  bool cq() const { return index & 1; }
  unsigned qid() const { return index >= 512 ? QID_INVALID : index >> 1; }
  unsigned value() const { return data & 0xffff; }
};

struct ApbResult {
  uint32_t rdata = 0;
  bool err = false;
  unsigned waits = 0;
};

struct Bench {
  Run& run;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtn_regs> dut;

  // Host side: writes waiting for AW and W, and writes waiting for BVALID
  std::deque<Doorbell> aw_queue, w_queue;
  std::deque<Doorbell> b_queue;
  // Doorbells whose BVALID has been seen and that the queue table has not taken
  std::deque<Doorbell> in_fifo;
  bool b_seen = false;

  int aw_percent = 100, w_percent = 100, b_ready_percent = 100, db_ready_percent = 100;
  bool db_hold = false;
  bool aw_held = false, w_held = false;
  bool db_valid_before = false;
  uint32_t db_before = 0;

  unsigned responses = 0, delivered = 0;

  Bench(Run& r, int argc, char** argv) : run(r) {
    ctx = make_context(run, argc, argv);
    dut = std::make_unique<Vtn_regs>(ctx.get());
    reset();
  }

  void drive_idle() {
    dut->pwr_run_i = 0;
    dut->pwr_exit_i = 0;
    dut->clr_i = 0;
    dut->flr_clr_i = 0;
    dut->s_axil_awvalid_i = 0;
    dut->s_axil_awaddr_i = 0;
    dut->s_axil_wvalid_i = 0;
    dut->s_axil_wdata_i = 0;
    dut->s_axil_wstrb_i = 0xf;
    dut->s_axil_bready_i = 0;
    dut->s_axil_arvalid_i = 0;
    dut->s_axil_araddr_i = 0;
    dut->s_axil_rready_i = 0;
    dut->apb_psel_i = 0;
    dut->apb_penable_i = 0;
    dut->apb_pwrite_i = 0;
    dut->apb_paddr_i = 0;
    dut->apb_pwdata_i = 0;
    dut->apb_pstrb_i = 0;
    dut->csts_i = 0;
    dut->db_ready_i = 0;
    dut->dberr_valid_i = 0;
    dut->dberr_i = 0;
    dut->fw_evt_i = 0;
    dut->qtab_rb_ready_i = 0;
    dut->qtab_rb_rsp_valid_i = 0;
    dut->cmd_rb_ready_i = 0;
    dut->cmd_rb_rsp_valid_i = 0;
    dut->ctl_rb_ready_i = 0;
    dut->ctl_rb_rsp_valid_i = 0;
    dut->irq_rb_ready_i = 0;
    dut->irq_rb_rsp_valid_i = 0;
  }

  void reset() {
    drive_idle();
    pulse_reset(*dut);

    // The power controller opens the ports a few cycles after reset
    for (int i = 0; i < 4; i++) step();
    dut->pwr_run_i = 1;
  }

  void write(const Doorbell& d) {
    aw_queue.push_back(d);
    w_queue.push_back(d);
  }

  Doorbell random_doorbell() {
    Doorbell d;
    d.index = run.chance(90) ? unsigned(run.range(0, 257)) : unsigned(run.range(512, 1023));
    d.data = uint32_t(run.rand());
    return d;
  }

  // ----------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------
  void drive_inputs() {
    // A valid stays up until its handshake
    bool aw = aw_held || (!aw_queue.empty() && run.chance(aw_percent));
    dut->s_axil_awvalid_i = aw;
    if (aw) dut->s_axil_awaddr_i = aw_queue.front().addr();
    bool w = w_held || (!w_queue.empty() && run.chance(w_percent));
    dut->s_axil_wvalid_i = w;
    if (w) dut->s_axil_wdata_i = w_queue.front().data;
    dut->s_axil_bready_i = run.chance(b_ready_percent);
    dut->db_ready_i = !db_hold && run.chance(db_ready_percent);
  }

  void step() {
    drive_inputs();
    dut->clk_i = 0;
    dut->eval();

    bool aw_fire = dut->s_axil_awvalid_i && dut->s_axil_awready_o;
    bool w_fire = dut->s_axil_wvalid_i && dut->s_axil_wready_o;
    bool b_fire = dut->s_axil_bvalid_o && dut->s_axil_bready_i;
    bool db_fire = dut->db_valid_o && dut->db_ready_i;
    uint32_t db = dut->db_o;

    // BVALID rises once the FIFO has taken the doorbell, and the doorbell
    // can leave in that same cycle
    if (dut->s_axil_bvalid_o && !b_seen) on_b(dut->s_axil_bresp_o);
    b_seen = dut->s_axil_bvalid_o && !b_fire;

    if (db_valid_before) {
      CHECK(run, dut->db_valid_o, "db_valid_o dropped before its handshake");
      CHECK(run, db == db_before, "db_o changed before its handshake: %07x then %07x", db_before, db);
    }
    // clr_i may drop a valid without its handshake
    db_valid_before = dut->db_valid_o && !db_fire && !dut->clr_i;
    db_before = db;
    aw_held = dut->s_axil_awvalid_i && !aw_fire;
    w_held = dut->s_axil_wvalid_i && !w_fire;

    dut->clk_i = 1;
    dut->eval();
    run.cycle++;

    if (aw_fire) aw_queue.pop_front();
    if (w_fire) {
      b_queue.push_back(w_queue.front());
      w_queue.pop_front();
    }
    if (db_fire) on_doorbell(db);
    CHECK(run, int(in_fifo.size()) <= DB_FIFO_DEPTH,
          "%zu doorbells answered and not yet sent to the queue table, the FIFO holds %d",
          in_fifo.size(), DB_FIFO_DEPTH);
    run.check_watchdog();
  }

  void on_b(unsigned resp) {
    CHECK(run, !b_queue.empty(), "B response with no write outstanding");
    if (b_queue.empty()) return;
    CHECK(run, resp == 0, "doorbell write answered with BRESP %u", resp);
    in_fifo.push_back(b_queue.front());
    b_queue.pop_front();
    responses++;
    run.progress();
  }

  void on_doorbell(uint32_t raw) {
    Bits got(L_DB.width);
    got.set(0, L_DB.width, raw);
    unsigned cq = unsigned(got.get(L_DB, "cq")), qid = unsigned(got.get(L_DB, "qid"));
    unsigned value = unsigned(got.get(L_DB, "value"));
    if (in_fifo.empty()) {
      run.error("doorbell cq %u qid %u value %u sent before its write was answered", cq, qid, value);
      return;
    }
    const Doorbell& want = in_fifo.front();
    CHECK(run, cq == want.cq() && qid == want.qid() && value == want.value(),
          "doorbell %u: got cq %u qid %u value %u, expected offset 0x%x cq %d qid %u value %u", delivered,
          cq, qid, value, want.addr(), want.cq(), want.qid(), want.value());
    in_fifo.pop_front();
    delivered++;
    run.progress();
  }

  // One APB transfer, setup phase then access phase until PREADY
  ApbResult apb(bool write, unsigned addr, uint32_t data = 0) {
    dut->apb_psel_i = 1;
    dut->apb_penable_i = 0;
    dut->apb_pwrite_i = write;
    dut->apb_paddr_i = addr;
    dut->apb_pwdata_i = write ? data : 0;
    dut->apb_pstrb_i = 0xf;
    step();

    dut->apb_penable_i = 1;
    ApbResult result;
    for (;;) {
      dut->eval();
      bool ready = dut->apb_pready_o;
      result.rdata = dut->apb_prdata_o;
      result.err = dut->apb_pslverr_o;
      step();
      if (ready) break;
      result.waits++;
      if (result.waits > 16) {
        run.error("APB %s of %03x got no PREADY in 16 cycles", write ? "write" : "read", addr);
        break;
      }
    }

    dut->apb_psel_i = 0;
    dut->apb_penable_i = 0;
    run.progress();
    return result;
  }

  void run_for(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  void drain(unsigned total) {
    while (delivered < total || responses < total) step();
  }
};

// ------------------------------------------------------------------
// Tests
// ------------------------------------------------------------------

// With the queue table holding db_ready_i low, exactly four doorbells are
// answered, and all of them leave in BAR0 order once it lets go
void test_fifo_depth(Bench& b) {
  const unsigned total = 8;
  b.db_hold = true;
  for (unsigned i = 0; i < total; i++) b.write(b.random_doorbell());
  b.run_for(200);
  CHECK(b.run, b.responses == DB_FIFO_DEPTH, "%u doorbell writes answered with db_ready_i held low, expected %d",
        b.responses, DB_FIFO_DEPTH);
  CHECK(b.run, b.delivered == 0, "%u doorbells sent while db_ready_i was low", b.delivered);

  // The write behind the full FIFO waits in the holding registers
  CHECK(b.run, !b.dut->s_axil_awready_o && !b.dut->s_axil_wready_o,
        "AWREADY or WREADY high with the FIFO full and a write held");

  b.db_hold = false;
  b.drain(total);
  CHECK(b.run, b.b_queue.empty() && b.in_fifo.empty(), "writes left over after the FIFO drained");
}

// clr_i empties the FIFO, and a doorbell written after it goes through
void test_clear(Bench& b) {
  b.db_hold = true;
  for (int i = 0; i < DB_FIFO_DEPTH; i++) b.write(b.random_doorbell());
  b.run_for(50);
  CHECK(b.run, b.responses == DB_FIFO_DEPTH, "%u doorbell writes answered before the clear", b.responses);

  b.dut->clr_i = 1;
  b.step();
  b.dut->clr_i = 0;
  b.in_fifo.clear();

  b.db_hold = false;
  b.run_for(50);
  CHECK(b.run, b.delivered == 0, "%u doorbells sent after clr_i emptied the FIFO", b.delivered);

  b.write(b.random_doorbell());
  while (b.delivered == 0) b.step();
  b.run_for(50);
  CHECK(b.run, b.delivered == 1 && b.responses == DB_FIFO_DEPTH + 1,
        "%u doorbells sent and %u writes answered in all, expected 1 and %d", b.delivered, b.responses,
        DB_FIFO_DEPTH + 1);
}

// Random doorbells with AW and W skewed, and random B and doorbell back-pressure
void test_random(Bench& b, unsigned total) {
  b.aw_percent = 60;
  b.w_percent = 60;
  b.b_ready_percent = 70;
  unsigned sent = 0;
  while (sent < total || b.delivered < total || b.responses < total) {
    if (sent < total && b.aw_queue.size() < 3 && b.run.chance(50)) {
      b.write(b.random_doorbell());
      sent++;
    }

    // Long stretches of db_ready_i low fill the FIFO
    if (b.run.chance(1)) b.db_hold = !b.db_hold;
    b.db_ready_percent = int(b.run.range(20, 100));
    b.step();
    if (b.db_hold && b.run.cycle % 1000 == 0) b.db_hold = false;
  }
}

// ID and SGL_SUPPORT hold their values through writes, which are answered
// without PSLVERR and leave every other global alone
void test_read_only(Bench& b) {
  struct Word {
    unsigned addr;
    uint32_t value;
    const char* name;
  };
  const Word words[] = {{APB_ID, ID_VALUE, "ID"}, {APB_SGL_SUPPORT, SGL_SUPPORT_VALUE, "SGL_SUPPORT"}};

  auto read_globals = [&b] {
    std::vector<uint32_t> values;
    for (unsigned i = 0; i < APB_GLOBAL_WORDS; i++) values.push_back(b.apb(false, 4 * i).rdata);
    return values;
  };

  // Values after reset
  for (const Word& w : words) {
    ApbResult r = b.apb(false, w.addr);
    CHECK(b.run, !r.err && r.rdata == w.value, "%s reads %08x (PSLVERR %d) after reset, expected %08x", w.name,
          r.rdata, r.err, w.value);
    CHECK(b.run, r.waits == 0, "%s read took %u wait cycles, expected none", w.name, r.waits);
  }
  std::vector<uint32_t> before = read_globals();

  // Writes ignored without PSLVERR
  for (const Word& w : words)
    for (uint32_t data : {0xffffffffu, 0u, ~w.value}) {
      ApbResult wr = b.apb(true, w.addr, data);
      CHECK(b.run, !wr.err && wr.waits == 0, "%s write of %08x: PSLVERR %d after %u wait cycles", w.name, data,
            wr.err, wr.waits);
      ApbResult rd = b.apb(false, w.addr);
      CHECK(b.run, !rd.err && rd.rdata == w.value, "%s reads %08x (PSLVERR %d) after a write of %08x", w.name,
            rd.rdata, rd.err, data);
    }

  std::vector<uint32_t> after = read_globals();
  for (unsigned i = 0; i < APB_GLOBAL_WORDS; i++)
    CHECK(b.run, after[i] == before[i], "APB %03x reads %08x after the read-only writes, %08x before", 4 * i,
          after[i], before[i]);

  // The next word is unmapped
  ApbResult wr = b.apb(true, APB_UNMAPPED, 0xffffffffu);
  ApbResult rd = b.apb(false, APB_UNMAPPED);
  CHECK(b.run, wr.err && rd.err && rd.rdata == 0, "unmapped APB %03x: write PSLVERR %d, read PSLVERR %d data %08x",
        APB_UNMAPPED, wr.err, rd.err, rd.rdata);
}

int main(int argc, char** argv) {
  Run run;
  run.test = "random";
  parse_args(run, argc, argv);
  run.watchdog = 2000;
  Bench b(run, argc, argv);
  const std::string& t = run.test;
  if (t == "db_fifo_depth") {
    test_fifo_depth(b);
  } else if (t == "db_clear") {
    test_clear(b);
  } else if (t == "db_random") {
    test_random(b, 3000);
  } else if (t == "apb_read_only") {
    test_read_only(b);
  } else {
    run.error("unknown test %s", t.c_str());
  }
  run.finish();
}
