// Test environment: the design, its peers, the host driver and scoreboards
#pragma once

#include <algorithm>
#include <cinttypes>

#include "Vtn_top.h"
#include "ref.h"
#include "rules.h"
#include "verilated.h"
#include "verilated_syms.h"
#include "vl_print.h"

namespace tb {

// Host memory map
constexpr uint64_t SQ_REGION = 0x0000100000000000ull;
constexpr uint64_t CQ_REGION = 0x0000200000000000ull;
constexpr uint64_t DATA_REGION = 0x0000300000000000ull;
constexpr uint64_t LIST_REGION = 0x0000400000000000ull;
constexpr uint64_t SGL_REGION = 0x0000500000000000ull;
constexpr uint64_t REGION_SIZE = 0x0000100000000000ull;

// SGL pointers of the faults that must not be followed, and the decoy data
// block placed next to each segment. The first page of the SGL region is
// never handed out, and the decoy address lies outside every region.
constexpr uint64_t UNREACHED_SEGMENT = SGL_REGION;
constexpr uint64_t DECOY_ADDRESS = 0x10000;
constexpr uint32_t DECOY_LENGTH = 0x7ffffff0;
constexpr uint64_t MSIX_BASE = 0xfee00000ull;
// A test may move a vector's Message Address to MSIX_BASE + 0x1000 k + 4v,
// with k up to 15 and any high word below 0x100
constexpr uint64_t MSIX_SPAN = 0x10000;
inline int msix_vector_of(uint64_t a) {
  uint64_t low = a & 0xffffffffull;
  if ((a >> 32) >= 0x100 || low < MSIX_BASE || low >= MSIX_BASE + MSIX_SPAN || (low & 0xfff) >= 4 * NUM_QUEUES)
    return -1;
  return (int)((low & 0xfff) / 4);
}

// Buffer map
constexpr uint64_t SLOT_BASE = 0x1000000000ull;
constexpr uint64_t FW_SCRATCH = 0x2000000000ull;
constexpr uint64_t FW_STALE = 0x3000000000ull;  // requests that must be refused point here
constexpr uint64_t FW_STALE_SIZE = 0x1000000ull;

// BAR0 and APB offsets
constexpr uint32_t R_CAP = 0x00, R_VS = 0x08, R_CC = 0x14, R_CSTS = 0x1c, R_AQA = 0x24, R_ASQ = 0x28, R_ACQ = 0x30;
constexpr uint32_t F_ID = 0x000, F_EVT_STATUS = 0x004, F_EVT_ENABLE = 0x008, F_DBERR_INFO = 0x00c;
constexpr uint32_t F_SLOT_BASE_LO = 0x010, F_SLOT_BASE_HI = 0x014, F_SLOT_COUNT = 0x018, F_ARB = 0x01c;
constexpr uint32_t F_COAL = 0x020, F_COAL_TICK = 0x024, F_PWR = 0x028, F_CSTS_VIEW = 0x02c, F_CC_VIEW = 0x030;
constexpr uint32_t F_SGL_SUPPORT = 0x034;
constexpr uint32_t F_CTL_STATUS = 0x100, F_CTL_ACK = 0x104, F_CTL_FATAL = 0x108;
constexpr uint32_t F_VEC_CD = 0x200, F_NS = 0x400;
constexpr uint32_t F_MB_POP = 0x800, F_MB_SEL = 0x804, F_MB_HOLD = 0x808, F_MB_STATUS = 0x80c;
constexpr uint32_t F_XFER_ADDR_LO = 0x810, F_XFER_ADDR_HI = 0x814, F_XFER_OFFSET = 0x818, F_XFER_CTRL = 0x81c;
constexpr uint32_t F_XFER_DONE = 0x820, F_CPL_DW0 = 0x824, F_CPL_CTRL = 0x828, F_XFER_TOTAL = 0x82c;
constexpr uint32_t F_MB_REFUSE = 0x830;
constexpr uint32_t F_SQE = 0x840;
constexpr uint32_t MB_REFUSE_VALID = 1u << 31;
inline uint32_t refuse_word(MbRequest request, unsigned tag) {
  return MB_REFUSE_VALID | (uint32_t)request << 12 | (tag & 1023);
}
inline uint32_t f_abort_ctrl(unsigned n) { return 0x110 + 16 * n; }
inline uint32_t f_abort_id(unsigned n) { return 0x114 + 16 * n; }
inline uint32_t f_sq(unsigned q, unsigned f) { return 0x4000 + 0x20 * q + 4 * f; }
inline uint32_t f_cq(unsigned q, unsigned f) { return 0x6000 + 0x20 * q + 4 * f; }
enum QField { QF_BASE_LO, QF_BASE_HI, QF_SIZE, QF_CFG, QF_DB, QF_ISSUE_HEAD, QF_HEAD, QF_OUTSTANDING };

enum EvtBit {
  EV_INV_DB,
  EV_ADMIN,
  EV_XFER_DONE,
  EV_SQE_RD_ERR,
  EV_HOST_WR_ERR,
  EV_STRAY,
  EV_ENABLED,
  EV_RESET_QUIET,
  EV_SHUTDOWN_QUIET,
  EV_ABORT_CLOSED,
  EV_MB_REFUSED,
  EV_COUNT
};

constexpr unsigned NUM_UNITS = 9;
static const char* const UNIT_NAMES[NUM_UNITS] = {"qtab", "arb", "sqf", "cmd", "prp", "dma", "hif", "cq", "irq"};

// PRP layout choices for one command
struct PrpOpts {
  unsigned offset = 0;       // PRP1 offset in its page, a multiple of 4
  unsigned list_offset = 0;  // offset of the first list entry in its page
  bool contiguous = false;   // data pages back to back
  bool bad_list_entry = false;
};

// SGL layout choices for one command. Data blocks are drawn in dwords from
// min_block to max_block bytes until they cover the transfer and extra_bytes
// more. A fault spoils one needed descriptor, in SGL1, in the first segment
// or in a later one.
enum class SglFault {
  NONE,
  TYPE,          // type not 0h, 2h or 3h
  SUBTYPE,       // subtype not 0h
  NOT_LAST,      // Segment descriptor inside a segment
  SEG_ZERO,      // Segment descriptor of length 0
  SEG_LENGTH,    // Segment descriptor length not a multiple of 16
  SEG_ADDRESS,   // Segment descriptor address not a multiple of 16
  SEG_IN_LAST,   // Segment descriptor at the end of the last segment
  DATA_ADDRESS,  // data block address not a multiple of 4
  DATA_LENGTH,   // data block length not a multiple of 4
  SHORT,         // the list ends before the transfer does
  POISON,        // segment read poisoned, UR or CA
  UR,
  CA
};
enum class SglAt { SGL1, FIRST, LATE };

struct SglOpts {
  enum Layout { BLOCK, SEGMENT, CHAIN } layout = SEGMENT;
  unsigned psdt = 1;
  unsigned chain_every = 256;  // descriptors per segment, the last naming the next
  size_t min_block = 4096, max_block = 4096;
  bool any_address = true;      // data blocks at any dword, segments at any 16 bytes
  double zero_blocks = 0.0;     // share of data blocks of length 0
  size_t extra_bytes = 0;       // described beyond the transfer
  unsigned garbage = 0;         // random descriptors after the last data block
  bool last_as_segment = false;  // the final segment named by a Segment descriptor
  SglFault fault = SglFault::NONE;
  SglAt at = SglAt::FIRST;
};

struct HostSq {
  bool exists = false;
  uint64_t base = 0;
  unsigned size = 0, tail = 0, head = 0, cqid = 0;
  std::map<uint16_t, CmdP> out;
  uint16_t next_cid = 0;
  bool hold_doorbell = false;
  // Bus view
  unsigned rung_tail = 0;
  std::vector<bool> arrived;
  unsigned arrived_head = 0, last_sqhd = 0;
  uint64_t db_cycle = 0, last_sqe_ar = 0;
  bool db_waiting = false;
  std::vector<uint64_t> db_latency;
  uint64_t fetched = 0, completed = 0;
};

struct HostCq {
  bool exists = false;
  uint64_t base = 0;
  unsigned size = 0, vector = 0;
  bool ien = false;
  // Controller side as seen on the bus
  unsigned ctl_tail = 0;
  bool ctl_phase = true;
  unsigned head_seen = 0;
  uint64_t posted = 0;
  // Host side
  unsigned head = 0;
  bool phase = true;
  bool reap = true;
  uint64_t reaped = 0;
};

// What Verilator's error lines of one cycle say, for the FAIL line. A known
// issue quotes this text, so the assertions are named in a fixed order and
// two that fire together never read as one of them alone.
inline std::string design_failure(const std::vector<std::string>& lines) {
  const std::string marker = "Assertion failed in ";
  std::vector<std::string> names, paths;
  std::string other;
  for (const auto& line : lines) {
    size_t at = line.find(marker);
    if (at == std::string::npos) {
      if (other.empty()) other = line.substr(line.find("%Error"));
      continue;
    }
    at += marker.size();
    std::string path = line.substr(at, line.find(':', at) - at);
    if (path.rfind("TOP.", 0) == 0) path.erase(0, 4);
    std::string name = path.substr(path.rfind('.') + 1);
    if (std::find(names.begin(), names.end(), name) == names.end()) names.push_back(name);
    if (std::find(paths.begin(), paths.end(), path) == paths.end()) paths.push_back(path);
  }
  if (names.empty()) return other.empty() ? "design error, no message captured" : "design error: " + other;

  std::sort(names.begin(), names.end());
  std::sort(paths.begin(), paths.end());
  auto join = [](const std::vector<std::string>& parts) {
    std::string text;
    for (const auto& part : parts) text += (text.empty() ? "" : ", ") + part;
    return text;
  };
  return std::string(names.size() == 1 ? "design assertion " : "design assertions ") + join(names) + " failed (" +
         join(paths) + ")";
}

class Env {
 public:
  VerilatedContext* ctx;
  Vtn_top* top;
  NsCfg ns[32];
  HostAxi host;
  BufAxi buf;
  Backend be;
  AxilMaster bar;
  ApbMaster apb;
  QChan qc;
  PortRules rules;
  Ref ref;
  HostSq sq[NUM_QUEUES];
  HostCq cq[NUM_QUEUES];

  uint64_t now = 0;
  uint64_t max_cycles = 2000000;
  unsigned length_scale = 1;  // soak tests run this many times longer
  uint64_t watchdog = 300000;
  bool in_reset = true;
  uint64_t reset_assert_errors = 0;
  unsigned reset_gen = 0;
  std::string name;

  // MSI-X view
  bool msix_masked[NUM_QUEUES];
  uint32_t msix_data[NUM_QUEUES];  // Message Data the next message must carry
  uint64_t msix_pending_cqe[NUM_QUEUES]{};  // messages owed, one per CQE
  bool msix_held[NUM_QUEUES]{};             // one message owed from a mask
  uint64_t msix_count[NUM_QUEUES]{};
  uint64_t reap_msix_seen_[NUM_QUEUES]{}, reap_polled_[NUM_QUEUES]{};
  bool check_reset_ports = true;  // port levels checked while rst_ni is low
  uint64_t reset_cycles_checked = 0;
  bool strict_msix = true;           // one message per CQE, with coalescing off
  bool coalescing = false;           // a message covers every CQE of its vector before it
  uint64_t quiet_from = UINT64_MAX;  // no CQE or MSI-X may be issued from this cycle on
  // The clear of a quiet reset comes after the setup phase of its CTL_ACK
  // write and at least a cycle before its PREADY, and a release it lets go
  // needs a few more cycles to reach AW, so the setup phase stands in for
  // the clear. From there to the next enable only releases of pending bits
  // may go out.
  uint64_t clear_from = UINT64_MAX;
  std::function<void()> on_reset_clear;
  // A test that races a mask against a message, or rewrites Message Data
  // under one, judges those messages itself
  bool msix_mask_race = false;
  std::function<bool(unsigned vector, uint32_t data)> msix_data_ok;
  // A message read out of the table just before its vector or the function
  // was masked still goes out, so a test that masks under traffic lets a
  // message through for this many cycles after the mask
  uint64_t mask_grace = 0;
  uint64_t msix_mask_at[NUM_QUEUES]{}, msix_pins_at = 0;
  // Every message judged by the reference model's MSI-X rules, which hold
  // only with coalescing off
  bool msix_ref_checks = false;
  std::function<void(unsigned vector, const HostWrite& w, uint64_t addr, uint32_t data)> on_msix_write;
  // A message with no CQE since the last one that the test allows, such as
  // the timer of CQEs that a held message released early already covered
  std::function<bool(unsigned v)> msix_spare;
  // With coalescing on, whether a message covers every CQE of its vector
  // before it, or else only one
  std::function<bool(unsigned v)> msix_covers_all;
  // Every CQE and message judged by the reference model's coalescing rules
  bool coal_checks = false;

  // Firmware view
  uint64_t evt_count[EV_COUNT]{};
  std::vector<uint32_t> dberr_info;
  std::deque<uint32_t> xfer_done;
  uint64_t xfer_requested = 0;
  uint64_t fw_image_base = 0, fw_image_len = 0;  // where firmware put Firmware Image Download data
  std::vector<unsigned> held_tags;
  bool fw_auto_ack_reset = true, fw_auto_ack_shutdown = true;
  bool fw_busy = false;
  uint32_t fw_evt_mask = (1u << EV_COUNT) - 1;  // events the firmware model acts on
  // Firmware work belongs to one controller epoch. A reset ends the epoch,
  // and the admin commands of the old one are abandoned, never completed.
  unsigned fw_epoch = 0;
  bool fw_stopped = false;
  bool xfer_errors_ok = false;  // host reads stopped, so transfers may fail
  bool mb_refusals_ok = false;  // the test sends mailbox requests for tags it does not own

  // Mailbox requests as the APB port answered them
  uint64_t mb_taken = 0, mb_refused = 0;
  std::vector<uint32_t> mb_refuse_words;  // MB_REFUSE as firmware read it on each refusal event

  // Firmware that also names tags it does not hold, about once in
  // `misuse_gap` cycles on average
  unsigned misuse_gap = 0;
  uint64_t misuse_sent = 0, misuse_refused = 0, misuse_done_tags = 0, misuse_fresh_tags = 0;

  // Figures
  uint64_t unit_on[NUM_UNITS]{}, clock_cycles = 0, clock_stopped_cycles = 0;
  std::vector<uint64_t> cpl_latency;  // back-end response to CQE AW
  uint64_t cqe_count = 0, cmds_done = 0, progress = 0;
  uint64_t window_start = 0;

  std::function<void()> each_cycle;
  std::function<void()> before_edge;  // sees this cycle's inputs and outputs, also with the clock stopped
  std::function<void()> after_edge;  // sees the outputs of the next cycle before the peers drive it
  std::function<void(unsigned vector, uint64_t aw_cycle)> on_msix;
  std::function<void(unsigned cq, const Cmd& c, uint64_t aw_cycle)> on_cqe_seen;
  std::function<void(unsigned sq, unsigned entries, uint64_t cycle)> on_sqe_read;
  std::map<unsigned, CmdP> read_slot_owner;  // last read chunk given each slot

  Env(VerilatedContext* c, const std::string& n)
      : ctx(c),
        top(new Vtn_top(c, "TOP")),
        host(top),
        buf(top),
        be(top, &buf, ns),
        bar(top),
        apb(top),
        qc(top),
        rules(top, &qc),
        ref(ns),
        name(n) {
    for (auto& m : msix_masked) m = true;
    for (unsigned v = 0; v < NUM_QUEUES; v++) msix_data[v] = 0x1000 + v;
    ref.media_err = &be.media_err;
    ref.host_mem = &host.mem;
    be.slot_base = SLOT_BASE;
    host.is_data_addr = [](uint64_t a) { return a >= DATA_REGION && a < DATA_REGION + REGION_SIZE; };
    rules.data_write = host.is_data_addr;
    rules.read_client = [](uint64_t a) {
      if (a >= SQ_REGION && a < SQ_REGION + REGION_SIZE) return (int)RC_SQF;
      if (a >= LIST_REGION && a < LIST_REGION + REGION_SIZE) return (int)RC_PRP;
      if (a >= SGL_REGION && a < SGL_REGION + REGION_SIZE) return (int)RC_PRP;
      return (int)RC_DMA;
    };
    rules.slot_base = SLOT_BASE;
    rules.vectors = NUM_QUEUES;
    rules.admin_tags = RefMailbox::ADMIN_TAGS;
    host.on_ar = [this](const HostRead& r) { on_host_ar(r); };
    host.on_rdone = [this](const HostRead& r) { on_host_rdone(r); };
    host.on_write = [this](const HostWrite& w) { on_host_write(w); };
    bar.on_write_accept = [this](const RegOp& op) { on_bar_write(op); };
    apb.on_done = [this](const RegOp& op) { on_apb_done(op); };
    apb.on_setup = [this](const RegOp& op) {
      if (op.write && op.addr == F_CTL_ACK && (op.data & 1) && quiet_from != UINT64_MAX && clear_from == UINT64_MAX) {
        clear_from = op.started;
        if (on_reset_clear) on_reset_clear();
      }
    };
    bar.on_write_b = [this](const RegOp& op) {
      if (op.addr >= 0x2000 && op.addr < 0x2000 + 16 * NUM_QUEUES && (op.addr & 15) == 12) {
        if (op.data & 1)
          ref.msix.write((op.addr - 0x2000) / 16, 3, op.data, now);
        else
          ref.coal.unmask_answered((op.addr - 0x2000) / 16, op.accepted, now);
      }
      // A controller reset begins when CC.EN first reads 0
      if (op.addr == R_CC) {
        if (cc_en_ && !(op.data & 1)) ref.coal.reset_begin(now);
        cc_en_ = op.data & 1;
      }
    };
    ref.coal.port_wait = [this](uint64_t from, uint64_t to) { return port_busy(from, to); };
    ref.coal.port_events = [this](uint64_t from, uint64_t to) { return between(port_events_, from, to); };
    bar.on_read_accept = [this](const RegOp& op) {
      if (op.addr >= 0x2000 && op.addr < 0x2000 + 16 * NUM_QUEUES && (op.addr & 15) < 12) port_events_.push_back(now);
    };
    ref.coal.ready_through = [this](uint64_t from, uint64_t to) { return awready_through(from, to); };
    ref.coal.horizon = [this] { return std::min(now, host.oldest_aw_waiting()); };
    ref.msix.on_block = [this](unsigned v, bool blocked, uint64_t at, bool side_band) {
      ref.coal.blocked(v, blocked, at, side_band);
    };
    be.on_desc = [this](const BeDesc& d) { on_be_desc(d); };
    be.on_rsp = [this](const BeDesc& d, unsigned s) {
      rsp_cycle_[d.tag] = now;
      progress++;
    };
    find_unit_en();
    drive_idle();

    // Reset at time zero. The reset synchronizer can start with its output
    // low, and the two-state model would then see no falling edge. We hold
    // test_en_i high, which takes reset straight from the pin, while rst_ni
    // falls, and lower it again before the first clock edge. No clock edge
    // is given, so every flop without reset keeps its random start value.
    top->test_en_i = 1;
    top->rst_ni = 1;
    top->eval();
    top->rst_ni = 0;
    top->eval();
    top->test_en_i = 0;
    top->eval();
  }
  ~Env() {
    top->final();
    delete top;
  }

  // ------------------------------------------------------------------
  // Clock and resets
  // ------------------------------------------------------------------
  void drive_idle() {
    top->clk_i = 0;
    top->rst_ni = 0;
    top->test_en_i = 0;
    top->qreqn_i = !qc.requesting();
    top->msix_en_i = 1;
    top->msix_fmask_i = 0;
    top->flr_req_i = 0;
    top->s_axil_awvalid_i = top->s_axil_wvalid_i = top->s_axil_arvalid_i = 0;
    top->s_axil_bready_i = top->s_axil_rready_i = 1;
    top->m_host_arready_i = top->m_host_awready_i = top->m_host_wready_i = 0;
    top->m_host_rvalid_i = top->m_host_bvalid_i = 0;
    top->m_buf_arready_i = top->m_buf_awready_i = top->m_buf_wready_i = 0;
    top->m_buf_rvalid_i = top->m_buf_bvalid_i = 0;
    top->be_desc_ready_i = top->be_cancel_ready_i = 0;
    top->be_rsp_valid_i = 0;
    top->apb_psel_i = top->apb_penable_i = 0;
  }

  // While rst_ni is low no port may take or offer a transfer, from the
  // cycle of the time-zero reset onwards
  void check_reset_outputs() {
    Vtn_top* t = top;
    reset_cycles_checked++;
    const std::pair<const char*, bool> wrong[] = {
        {"s_axil_awready_o", t->s_axil_awready_o}, {"s_axil_wready_o", t->s_axil_wready_o},
        {"s_axil_arready_o", t->s_axil_arready_o}, {"apb_pready_o", t->apb_pready_o},
        {"m_host_rready_o", t->m_host_rready_o},   {"m_host_bready_o", t->m_host_bready_o},
        {"m_buf_rready_o", t->m_buf_rready_o},     {"m_buf_bready_o", t->m_buf_bready_o},
        {"be_rsp_ready_o", t->be_rsp_ready_o},     {"s_axil_bvalid_o", t->s_axil_bvalid_o},
        {"s_axil_rvalid_o", t->s_axil_rvalid_o},   {"m_host_arvalid_o", t->m_host_arvalid_o},
        {"m_host_awvalid_o", t->m_host_awvalid_o}, {"m_host_wvalid_o", t->m_host_wvalid_o},
        {"m_buf_arvalid_o", t->m_buf_arvalid_o},   {"m_buf_awvalid_o", t->m_buf_awvalid_o},
        {"m_buf_wvalid_o", t->m_buf_wvalid_o},     {"be_desc_valid_o", t->be_desc_valid_o},
        {"be_cancel_valid_o", t->be_cancel_valid_o}, {"qacceptn_o", t->qacceptn_o},
        {"qdeny_o", t->qdeny_o},                   {"qactive_o low", !t->qactive_o},
        {"aspm_idle_o", t->aspm_idle_o},           {"fw_irq_o", t->fw_irq_o},
        {"flr_done_o", t->flr_done_o}};
    std::string names;
    for (auto& [name, bad] : wrong)
      if (bad) names += std::string(names.empty() ? "" : ", ") + name;
    if (!names.empty() && reset_outputs_seen_.insert(names).second) fail("while rst_ni is low: %s", names.c_str());
  }

  void cycle() {
    top->eval();
    if (coal_checks) busy_sum_.push_back(busy_sum_.back() + (top->m_host_awvalid_o || top->m_host_wvalid_o));
    // An FLR begins in the cycle after flr_req_i rises
    if (top->flr_req_i && !flr_seen_ && !in_reset) ref.coal.reset_begin(now + 1);
    flr_seen_ = top->flr_req_i;
    bool msix_off = top->msix_fmask_i || !top->msix_en_i;
    if (msix_off != msix_off_changes_.rbegin()->second) msix_off_changes_[now] = msix_off;
    if (top->m_host_awready_i != awready_changes_.rbegin()->second) awready_changes_[now] = top->m_host_awready_i;
    // The side band counts from the cycle after the edge that samples it
    if (!in_reset) ref.msix.pins(top->msix_fmask_i, top->msix_en_i, now + 1);
    if (check_reset_ports && in_reset && !top->rst_ni) check_reset_outputs();
    if (!in_reset) qc.step(now);
    if (before_edge) before_edge();
    bool stopped = qc.clock_stopped();
    if (!in_reset) rules.step(now, !stopped);
    check_stale_buffer();
    if (!in_reset && !stopped) check_cancel_one();
    // With the instance clock stopped no transfer can complete, but the
    // peers keep their own clocks and go on driving their valids
    if (!in_reset && !stopped) {
      bar.note_b(now);
      host.pre_edge(now);
      buf.pre_edge(now);
      be.pre_edge(now);
      bar.pre_edge(now);
      apb.pre_edge(now);
    }
    if (!stopped) {
      top->clk_i = 1;
      top->eval();
      sample_unit_en();
      top->clk_i = 0;
      clock_cycles++;
    } else {
      clock_stopped_cycles++;
    }
    if (after_edge) after_edge();
    if (!in_reset) {
      host.post_edge(now);
      buf.post_edge(now);
      be.post_edge(now);
      bar.post_edge(now);
      apb.post_edge(now);
    }
    advance();
  }

  void advance() {
    now++;
    log().cycle = now;
    std::vector<std::string> errors = take_design_errors();
    if (ctx->errorCount() > design_errors_) {
      design_errors_ = ctx->errorCount();
      std::string failure = design_failure(errors);
      // Assertions are disabled in reset, so one that fires there is kept
      // apart and checked by the reset_assertions test alone
      if (in_reset || now < reset_end_ + 3) {
        reset_assert_errors++;
        note("%s during reset", failure.c_str());
      } else {
        fail("%s", failure.c_str());
      }
    }
    if (coal_checks) ref.coal.tick(now);
    if (coal_checks && !(now & 15) && !host.aw_waiting()) {
      std::string late = ref.coal.check(now);
      if (!late.empty()) fail("MSI-X coalescing: %s", late.c_str());
    }
    if (each_cycle) each_cycle();
    sched().run();
    check_watchdog();
  }

  // Hard reset of the design and every peer
  void hard_reset(unsigned cycles_low = 8) {
    in_reset = true;
    reset_gen++;
    top->rst_ni = 0;
    host.reset();
    for (auto& reads : sqe_reads_) reads.clear();
    sqe_read_sq_.clear();
    buf.reset();
    be.reset();
    bar.reset();
    apb.reset();
    qc.reset();
    drive_idle();
    for (unsigned i = 0; i < cycles_low; i++) cycle();
    ref.coal.pin_reset(now);
    cc_en_ = false;
    forget_controller_state(true);
    ref.mb.pin_reset();
    top->rst_ni = 1;
    in_reset = false;
    reset_end_ = now;
    rules.reset(now);
    qc.reset_done(now);
  }

  // Drop everything the host had in flight after a reset of the controller
  void forget_controller_state(bool hard) {
    for (unsigned q = 0; q < NUM_QUEUES; q++) {
      for (auto& [cid, c] : sq[q].out) {
        c->dropped = true;
        ref.drop_io(*c);
      }
      sq[q] = HostSq{};
      cq[q] = HostCq{};
    }
    ref.controller_reset();
    for (unsigned v = 0; v < NUM_QUEUES; v++) {
      msix_pending_cqe[v] = 0;
      msix_held[v] = false;
    }
    if (hard) {
      for (auto& m : msix_masked) m = true;
      ref.msix.reset(now);
    }
    coal_restart(hard);
    fw_epoch++;
    held_tags.clear();
    tag_cmd_.clear();
    cancelled_.clear();
    page_owner_.clear();
    read_slot_owner.clear();
    xfer_requested = xfer_done.size();
  }

  bool outstanding() const {
    for (unsigned q = 0; q < NUM_QUEUES; q++)
      if (!sq[q].out.empty()) return true;
    return false;
  }
  size_t outstanding_count() const {
    size_t n = 0;
    for (unsigned q = 0; q < NUM_QUEUES; q++) n += sq[q].out.size();
    return n;
  }

  void check_watchdog() {
    if (progress != last_progress_ || !outstanding()) {
      last_progress_ = progress;
      last_progress_cycle_ = now;
    } else if (now - last_progress_cycle_ > watchdog) {
      fail("no progress for %" PRIu64 " cycles with %zu commands outstanding", watchdog, outstanding_count());
      note("firmware events: reset quiet %llu, shutdown quiet %llu, enabled %llu; back end open %zu, host reads %zu",
           (unsigned long long)evt_count[EV_RESET_QUIET], (unsigned long long)evt_count[EV_SHUTDOWN_QUIET],
           (unsigned long long)evt_count[EV_ENABLED], be.outstanding(), host.reads_outstanding());
      int shown = 0;
      for (unsigned q = 0; q < NUM_QUEUES && shown < 4; q++)
        for (auto& [cid, c] : sq[q].out) {
          if (shown++ == 4) break;
          note("waiting: SQ %u CID %u opcode %02x submitted @%" PRIu64 ", SQ fetched head %u tail %u", q, cid,
               c->opcode(), c->submitted, sq[q].arrived_head, sq[q].rung_tail);
        }
      last_progress_cycle_ = now;
    }
    if (now > max_cycles && !log().failed) fail("test ran past %" PRIu64 " cycles", max_cycles);
  }

  // ------------------------------------------------------------------
  // Clock-enable duty from tn_pwr
  // ------------------------------------------------------------------
  void find_unit_en() {
    const VerilatedScopeNameMap* m = ctx->scopeNameMap();
    if (!m) return;
    for (const auto& [scope_name, scope] : *m) {
      const VerilatedVarNameMap* vars = scope->varsp();
      if (!vars) continue;
      auto it = vars->find("unit_en");
      if (it == vars->end()) continue;
      unit_en_ = &it->second;
      break;
    }
  }
  bool have_unit_en() const { return unit_en_ != nullptr; }
  void sample_unit_en() {
    if (!unit_en_) return;
    uint32_t v = 0;
    void* d = unit_en_->datap();
    if (unit_en_->entSize() <= 1)
      v = *(uint8_t*)d;
    else if (unit_en_->entSize() <= 2)
      v = *(uint16_t*)d;
    else
      v = *(uint32_t*)d;
    for (unsigned u = 0; u < NUM_UNITS; u++) unit_on[u] += (v >> u) & 1;
  }
  void reset_figures() {
    for (auto& u : unit_on) u = 0;
    clock_cycles = clock_stopped_cycles = 0;
    window_start = now;
    host.r_beats = host.r_payload_beats = host.w_beats = host.w_payload_beats = 0;
    cpl_latency.clear();
  }
  double duty(unsigned u) const {
    uint64_t total = clock_cycles + clock_stopped_cycles;
    return total ? 100.0 * unit_on[u] / total : 0.0;
  }
  void print_duty(const char* label = "duty") {
    if (!unit_en_) {
      std::printf("FIGURE %s unavailable (tn_pwr unit_en not public)\n", label);
      return;
    }
    std::printf("FIGURE %s", label);
    for (unsigned u = 0; u < NUM_UNITS; u++) std::printf(" %s=%.2f%%", UNIT_NAMES[u], duty(u));
    std::printf("\n");
  }

  // ------------------------------------------------------------------
  // Host memory allocation
  // ------------------------------------------------------------------
  uint64_t alloc_page(uint64_t region) {
    for (;;) {
      uint64_t p = region + (urand(1, (1ull << 28) - 1) << 12);
      if (!used_pages_.count(p)) {
        used_pages_.insert(p);
        return p;
      }
    }
  }
  void free_page(uint64_t p) { used_pages_.erase(p); }

  // ------------------------------------------------------------------
  // Commands
  // ------------------------------------------------------------------
  CmdP new_cmd(unsigned opcode) {
    auto c = std::make_shared<Cmd>();
    c->dw[0] = opcode;
    return c;
  }

  // Data pages and PRP entries for a transfer
  void build_prp(Cmd& c, size_t len, const PrpOpts& o) {
    c.len = len;
    c.offset = o.offset;
    size_t npages = (o.offset + len + 4095) / 4096;
    c.pages.clear();
    if (o.contiguous) {
      // The pages after the first must be free as well
      uint64_t first = 0;
      for (bool free = false; !free;) {
        first = alloc_page(DATA_REGION);
        free = true;
        for (size_t i = 1; i < npages; i++) free &= !used_pages_.count(first + 4096 * i);
        if (!free) free_page(first);
      }
      for (size_t i = 0; i < npages; i++) {
        uint64_t p = first + 4096 * i;
        used_pages_.insert(p);
        c.pages.push_back(p);
      }
    } else {
      for (size_t i = 0; i < npages; i++) c.pages.push_back(alloc_page(DATA_REGION));
    }
    uint64_t prp1 = c.pages[0] + o.offset, prp2 = 0;
    if (npages == 2) {
      prp2 = c.pages[1];
    } else if (npages > 2) {
      uint64_t lp = alloc_page(LIST_REGION);
      c.list_pages.push_back(lp);
      uint64_t at = lp + o.list_offset;
      prp2 = at;
      for (size_t i = 1; i < npages; i++) {
        bool page_end = ((at + 8) & 4095) == 0;
        if (page_end && i + 1 < npages) {
          uint64_t next = alloc_page(LIST_REGION);
          c.list_pages.push_back(next);
          host.mem.wr64(at, next);
          at = next;
        }
        uint64_t entry = c.pages[i];
        if (o.bad_list_entry && i == npages - 1) {
          entry += 0x200;
          c.list_entry_offset = true;
        }
        host.mem.wr64(at, entry);
        at += 8;
      }
    }
    c.dw[6] = (uint32_t)prp1;
    c.dw[7] = (uint32_t)(prp1 >> 32);
    c.dw[8] = (uint32_t)prp2;
    c.dw[9] = (uint32_t)(prp2 >> 32);
  }

  // Contiguous pages of a region, all free
  uint64_t alloc_run(uint64_t region, size_t npages) {
    for (;;) {
      uint64_t first = alloc_page(region);
      bool free = true;
      for (size_t i = 1; i < npages; i++) free &= !used_pages_.count(first + 4096 * i);
      if (!free) {
        free_page(first);
        continue;
      }
      for (size_t i = 1; i < npages; i++) used_pages_.insert(first + 4096 * i);
      return first;
    }
  }

  // Data blocks, segments and SGL1 for a transfer. Returns false when the
  // layout has no needed descriptor of the kind the fault asks for, and the
  // list is then left without a fault.
  bool build_sgl(Cmd& c, size_t len, const SglOpts& o) {
    struct Desc {
      uint64_t addr;
      uint32_t len;
      unsigned id;
    };
    using F = SglFault;
    auto one_of = [](std::initializer_list<unsigned> v) { return *(v.begin() + urand(0, v.size() - 1)); };
    c.len = len;
    c.sgl = true;
    c.pages.clear();
    c.list_pages.clear();
    c.pieces.clear();
    c.dw[0] = (c.dw[0] & ~0xc000u) | (o.psdt & 3) << 14;
    bool whole = o.fault == F::SHORT || o.fault == F::SEG_IN_LAST;
    size_t extra = whole ? 0 : o.extra_bytes;
    unsigned garbage = whole ? 0 : o.garbage;

    // Block sizes
    std::vector<size_t> sizes;
    size_t target = len + extra, total = 0;
    if (o.layout == SglOpts::BLOCK) {
      sizes.push_back(target);
      total = target;
    }
    while (total < target) {
      size_t n = chance(o.zero_blocks) ? 0 : 4 * urand(o.min_block / 4, o.max_block / 4);
      n = std::min(n, target - total);
      sizes.push_back(n);
      total += n;
    }
    if (whole)
      while (!sizes.back()) sizes.pop_back();
    if (o.fault == F::SHORT) {
      size_t& last = sizes.back();
      last -= 4 * urand(1, last / 4);
    }

    // Data blocks in host memory, some packed behind the one before
    std::vector<Desc> list;
    uint64_t run_at = 0, run_end = 0;
    size_t at = 0;
    for (size_t n : sizes) {
      uint64_t a;
      size_t gap = o.any_address ? 4 * urand(0, 8) : 0;
      if (run_at && run_at + gap + n <= run_end && chance(0.3)) {
        a = run_at + gap;
      } else {
        unsigned offset = o.any_address ? 4 * urand(0, 1023) : 0;
        size_t npages = (offset + n + 4095) / 4096;
        if (!npages) npages = 1;
        uint64_t first = alloc_run(DATA_REGION, npages);
        for (size_t i = 0; i < npages; i++) c.pages.push_back(first + 4096 * i);
        a = first + offset;
        run_end = first + 4096 * npages;
      }
      run_at = a + n;
      if (at < len && n) c.pieces.push_back({a, std::min(n, len - at), at});
      list.push_back({a, (uint32_t)n, SGL_DATA << 4});
      at += n;
    }
    for (unsigned g = 0; g < garbage; g++) {
      unsigned id = (unsigned)urand(0, 255);
      if (g + 1 == garbage && ((id >> 4) == SGL_SEGMENT || (id >> 4) == SGL_LAST)) id = 0x10 | (id & 15);
      list.push_back({urand(0, ~0ull), (uint32_t)urand(0, ~0u), id});
    }

    // Segments of at most chain_every descriptors, each but the last ending
    // in a pointer to the next
    std::vector<std::vector<Desc>> segs;
    Desc sgl1;
    if (o.layout == SglOpts::BLOCK && list.size() == 1) {
      sgl1 = list[0];
    } else {
      unsigned per = o.layout == SglOpts::CHAIN ? std::max(2u, o.chain_every) : ~0u;
      size_t k = 0;
      while (k < list.size()) {
        size_t left = list.size() - k;
        size_t take = left <= per ? left : per - 1;
        segs.emplace_back(list.begin() + k, list.begin() + k + take);
        k += take;
      }
      sgl1 = {0, 0, SGL_SEGMENT << 4};
    }
    std::vector<uint64_t> seg_addr(segs.size());
    for (size_t s_ = 0; s_ + 1 < segs.size(); s_++) segs[s_].push_back({0, 0, 0});
    for (size_t s_ = 0; s_ < segs.size(); s_++) {
      uint64_t bytes = 16 * segs[s_].size();
      unsigned offset = o.any_address ? 16 * urand(0, 255) : 0;
      size_t npages = (offset + bytes + 4095) / 4096;
      uint64_t first = alloc_run(SGL_REGION, npages);
      for (size_t i = 0; i < npages; i++) c.list_pages.push_back(first + 4096 * i);
      seg_addr[s_] = first + offset;
    }
    for (size_t s_ = 0; s_ + 1 < segs.size(); s_++) {
      bool final_next = s_ + 2 == segs.size();
      segs[s_].back() = {seg_addr[s_ + 1], (uint32_t)(16 * segs[s_ + 1].size()),
                         (final_next && !o.last_as_segment ? SGL_LAST : SGL_SEGMENT) << 4};
    }
    if (!segs.empty())
      sgl1 = {seg_addr[0], (uint32_t)(16 * segs[0].size()),
              (segs.size() == 1 && !o.last_as_segment ? SGL_LAST : SGL_SEGMENT) << 4};

    // Transfer bytes before each descriptor, and where a fault may go
    std::vector<std::vector<size_t>> before(segs.size());
    size_t sum = 0;
    for (size_t s_ = 0; s_ < segs.size(); s_++)
      for (const Desc& d : segs[s_]) {
        before[s_].push_back(sum);
        if ((d.id >> 4) == SGL_DATA) sum += d.len;
      }
    auto needed_in = [&](size_t s_, bool data, bool not_last) {
      std::vector<size_t> v;
      for (size_t p = 0; p < segs[s_].size(); p++) {
        bool is_data = (segs[s_][p].id >> 4) == SGL_DATA;
        if (before[s_][p] < len && is_data == data && (!not_last || p + 1 < segs[s_].size())) v.push_back(p);
      }
      return v;
    };
    // Segment the fault goes in: the first, or the last one holding a
    // needed descriptor of the kind
    auto pick_segment = [&](bool data, bool not_last) -> int {
      if (segs.empty()) return -1;
      if (o.at == SglAt::FIRST) return needed_in(0, data, not_last).empty() ? -1 : 0;
      for (size_t s_ = segs.size(); s_-- > 1;)
        if (!needed_in(s_, data, not_last).empty()) return (int)s_;
      return -1;
    };
    auto choose = [&](bool data, bool not_last) -> Desc* {
      if (o.at == SglAt::SGL1) return (data == ((sgl1.id >> 4) == SGL_DATA)) ? &sgl1 : nullptr;
      int s_ = pick_segment(data, not_last);
      if (s_ < 0) return nullptr;
      auto v = needed_in(s_, data, not_last);
      return &segs[s_][v[urand(0, v.size() - 1)]];
    };

    unsigned intent = ST_OK;
    Desc* d = nullptr;
    switch (o.fault) {
      case F::NONE:
        break;
      case F::TYPE:
        d = choose(true, false);
        if (!d) d = choose(false, false);
        if (d) d->id = one_of({1u, 4u, 5u, 7u, 8u, 0xau, 0xfu}) << 4;
        intent = ST_SGL_TYPE;
        break;
      case F::SUBTYPE:
        d = choose(true, false);
        if (!d) d = choose(false, false);
        if (d) d->id = (d->id & 0xf0) | (unsigned)urand(1, 15);
        intent = ST_SGL_TYPE;
        break;
      case F::NOT_LAST:
        d = o.at == SglAt::SGL1 ? nullptr : choose(true, true);
        if (d) *d = {UNREACHED_SEGMENT, 16, (chance(0.5) ? SGL_SEGMENT : SGL_LAST) << 4};
        intent = ST_SGL_COUNT;
        break;
      case F::SEG_ZERO:
      case F::SEG_LENGTH:
      case F::SEG_ADDRESS:
        d = choose(false, false);
        if (d && o.fault == F::SEG_ZERO) d->len = 0;
        if (d && o.fault == F::SEG_LENGTH) d->len += 4 * urand(1, 3);
        if (d && o.fault == F::SEG_ADDRESS) d->addr += 4 * urand(1, 3);
        intent = ST_SGL_SEG_INVALID;
        break;
      case F::SEG_IN_LAST:
        if (!segs.empty() && o.at != SglAt::SGL1 && !o.last_as_segment && (o.at == SglAt::FIRST) == (segs.size() == 1))
          d = &segs.back().back();
        if (d) *d = {UNREACHED_SEGMENT, 16, (chance(0.5) ? SGL_SEGMENT : SGL_LAST) << 4};
        intent = ST_SGL_SEG_INVALID;
        break;
      case F::DATA_ADDRESS:
      case F::DATA_LENGTH:
        d = choose(true, false);
        if (d && o.fault == F::DATA_ADDRESS) d->addr += one_of({1u, 2u, 3u});
        if (d && o.fault == F::DATA_LENGTH) d->len = d->len >= 4 ? d->len - one_of({1u, 2u, 3u}) : d->len + one_of({1u, 2u, 3u});
        intent = ST_SGL_LENGTH;
        break;
      case F::SHORT:
        d = &sgl1;
        intent = ST_SGL_LENGTH;
        break;
      case F::POISON:
      case F::UR:
      case F::CA: {
        d = o.at == SglAt::SGL1 ? nullptr : choose(true, false);
        if (!d) d = o.at == SglAt::SGL1 ? nullptr : choose(false, false);
        if (d) {
          size_t s_ = 0;
          while (!(d >= segs[s_].data() && d < segs[s_].data() + segs[s_].size())) s_++;
          uint64_t block = (seg_addr[s_] + 16 * (d - segs[s_].data())) & ~511ull;
          host.bad_blocks[block] = o.fault == F::POISON ? HResp::POISON : o.fault == F::UR ? HResp::UR : HResp::CA;
          ref.bad_blocks.insert(block);
        }
        intent = ST_DATA_XFER;
        break;
      }
    }
    bool placed = o.fault == F::NONE || d;
    c.sgl_intent = placed ? (int)intent : ST_OK;

    // Into host memory and the SQE
    for (size_t s_ = 0; s_ < segs.size(); s_++)
      for (size_t p = 0; p < segs[s_].size(); p++) {
        uint64_t a = seg_addr[s_] + 16 * p;
        const Desc& e = segs[s_][p];
        host.mem.wr64(a, e.addr);
        host.mem.wr32(a + 8, e.len);
        host.mem.wr32(a + 12, (uint32_t)e.id << 24 | (uint32_t)urand(0, 0xffffff));
      }

    for (size_t s_ = 0; s_ < segs.size(); s_++) place_decoys(seg_addr[s_], seg_addr[s_] + 16 * segs[s_].size());
    c.dw[6] = (uint32_t)sgl1.addr;
    c.dw[7] = (uint32_t)(sgl1.addr >> 32);
    c.dw[8] = sgl1.len;
    c.dw[9] = (uint32_t)sgl1.id << 24 | (uint32_t)urand(0, 0xffffff);
    c.index_pieces();
    return placed;
  }

  // A segment read may cover the 16 bytes on either side of a segment. We
  // put a good data block there that points outside every region, so any
  // use of it fails a host check.
  void place_decoys(uint64_t start, uint64_t end) {
    for (auto [a, covered] : {std::pair{start - 16, (start & 16) != 0}, std::pair{end, (end & 16) != 0}}) {
      if (!covered) continue;
      host.mem.wr64(a, DECOY_ADDRESS);
      host.mem.wr32(a + 8, DECOY_LENGTH);
      host.mem.wr32(a + 12, (uint32_t)SGL_DATA << 28);
    }
  }

  // Read or write of nlb+1 blocks
  CmdP make_rw(bool write, unsigned nsid, uint64_t slba, unsigned nlb, PrpOpts o = {}) {
    auto c = rw_cmd(write, nsid, slba, nlb);
    build_prp(*c, c->len, o);
    fill_host_data(*c);
    return c;
  }
  CmdP make_rw(bool write, unsigned nsid, uint64_t slba, unsigned nlb, const SglOpts& o) {
    auto c = rw_cmd(write, nsid, slba, nlb);
    build_sgl(*c, c->len, o);
    fill_host_data(*c);
    return c;
  }
  CmdP rw_cmd(bool write, unsigned nsid, uint64_t slba, unsigned nlb) {
    auto c = new_cmd(write ? 0x01 : 0x02);
    c->dw[1] = nsid;
    c->dw[10] = (uint32_t)slba;
    c->dw[11] = (uint32_t)(slba >> 32);
    c->dw[12] = nlb;
    unsigned bs = (nsid >= 1 && nsid <= 32) ? ns[nsid - 1].bs() : 512;
    c->len = (size_t)(nlb + 1) * bs;
    if (c->len > MAX_XFER + 4096) c->len = 4096;
    c->c2h = !write;
    return c;
  }
  void fill_host_data(Cmd& c) {
    if (c.c2h) return;
    c.wdata.resize(c.len);
    for (auto& b : c.wdata) b = urand(0, 255);
    put_host_data(c);
  }

  // Write data at its host address. An SGL that ends early holds only part
  // of it.
  void put_host_data(const Cmd& c) {
    if (!c.sgl) {
      for (size_t i = 0; i < c.len; i++) host.mem.set(c.host_addr(i), c.wdata[i]);
      return;
    }
    for (const SglPiece& p : c.pieces)
      for (size_t i = 0; i < p.len; i++) host.mem.set(p.addr + i, c.wdata[p.at + i]);
  }

  CmdP make_flush(unsigned nsid) {
    auto c = new_cmd(0x00);
    c->dw[1] = nsid;
    return c;
  }
  CmdP make_write_zeroes(unsigned nsid, uint64_t slba, unsigned nlb) {
    auto c = new_cmd(0x08);
    c->dw[1] = nsid;
    c->dw[10] = (uint32_t)slba;
    c->dw[11] = (uint32_t)(slba >> 32);
    c->dw[12] = nlb;
    return c;
  }

  // Dataset Management with nr+1 ranges, each of one to 256 blocks
  CmdP make_dsm(unsigned nsid, unsigned nr, bool deallocate, PrpOpts o = {}) {
    auto c = dsm_cmd(nsid, nr, deallocate);
    build_prp(*c, 16 * (nr + 1), o);
    fill_ranges(*c);
    return c;
  }
  CmdP make_dsm(unsigned nsid, unsigned nr, bool deallocate, const SglOpts& o) {
    auto c = dsm_cmd(nsid, nr, deallocate);
    build_sgl(*c, 16 * (nr + 1), o);
    fill_ranges(*c);
    return c;
  }
  CmdP dsm_cmd(unsigned nsid, unsigned nr, bool deallocate) {
    auto c = new_cmd(0x09);
    c->dw[1] = nsid;
    c->dw[10] = nr;
    c->dw[11] = deallocate ? 4 : 0;
    return c;
  }
  void fill_ranges(Cmd& c) {
    c.wdata.resize(c.len);
    for (size_t r = 0; r < c.len / 16; r++) {
      uint8_t* e = &c.wdata[16 * r];
      uint32_t attr = (uint32_t)urand(0, 0xffffffffu), blocks = (uint32_t)urand(1, 256);
      uint64_t slba = urand(0, 1u << 20);
      std::memcpy(e, &attr, 4);
      std::memcpy(e + 4, &blocks, 4);
      std::memcpy(e + 8, &slba, 8);
    }
    put_host_data(c);
  }

  // Place a command on an SQ and ring its doorbell unless held
  CmdP submit(unsigned q, CmdP c, bool ring = true) {
    HostSq& s = sq[q];
    if (!s.exists) {
      fail("submit to SQ %u that the host has not created", q);
      return c;
    }
    if ((s.tail + 1) % s.size == s.head) {
      fail("test bug: SQ %u full", q);
      return c;
    }
    do {
      s.next_cid++;
    } while (s.out.count(s.next_cid));
    c->cid = s.next_cid;
    c->sqid = q;
    c->dw[0] = (c->dw[0] & 0xffff) | (uint32_t)c->cid << 16;
    if (q == 0)
      ref.predict_admin(*c);
    else
      ref.predict_io(*c);
    uint64_t a = s.base + 64ull * s.tail;
    for (int i = 0; i < 16; i++) host.mem.wr32(a + 4 * i, c->dw[i]);
    s.tail = (s.tail + 1) % s.size;
    s.out[c->cid] = c;
    c->submitted = now;
    for (uint64_t p : c->pages) page_owner_[p] = c;
    for (uint64_t p : c->list_pages) page_owner_[p] = c;
    if (ring && !s.hold_doorbell) ring_sq(q);
    return c;
  }
  bool sq_full(unsigned q) const { return (sq[q].tail + 1) % sq[q].size == sq[q].head; }
  void ring_sq(unsigned q) { bar.post(0x1000 + 8 * q, sq[q].tail); }

  Task<> wait_done(CmdP c) {
    co_await until([c = c.get()] { return c->done || c->dropped; });
  }
  Task<CmdP> run_admin(CmdP c) {
    submit(0, c);
    co_await until([c = c.get()] { return c->done || c->dropped; });
    co_return c;
  }

  // Create an I/O CQ and SQ pair through the admin queue
  Task<bool> create_cq(unsigned q, unsigned size, unsigned vector, bool ien = true, uint64_t base = 0) {
    auto c = new_cmd(0x05);
    if (!base) base = CQ_REGION + ((uint64_t)q << 24);
    c->dw[6] = (uint32_t)base;
    c->dw[7] = (uint32_t)(base >> 32);
    c->dw[10] = q | (size - 1) << 16;
    c->dw[11] = 1 | (ien ? 2 : 0) | vector << 16;
    // Zero the ring so stale phase bits do not look like entries
    for (uint64_t i = 0; i < 16ull * size; i += 4096) host.mem.write(base + i, std::vector<uint8_t>(4096).data(), 4096);
    co_await run_admin(c);
    if (c->status != ST_OK) co_return false;
    HostCq& h = cq[q];
    h = HostCq{};
    h.exists = true;
    h.base = base;
    h.size = size;
    h.vector = vector;
    h.ien = ien;
    co_return true;
  }
  Task<bool> create_sq(unsigned q, unsigned size, unsigned cqid, unsigned prio = 0, uint64_t base = 0) {
    auto c = new_cmd(0x01);
    if (!base) base = SQ_REGION + ((uint64_t)q << 24);
    c->dw[6] = (uint32_t)base;
    c->dw[7] = (uint32_t)(base >> 32);
    c->dw[10] = q | (size - 1) << 16;
    c->dw[11] = 1 | prio << 1 | cqid << 16;
    co_await run_admin(c);
    if (c->status != ST_OK) co_return false;
    HostSq& h = sq[q];
    h = HostSq{};
    h.exists = true;
    h.base = base;
    h.size = size;
    h.cqid = cqid;
    h.arrived.assign(size, false);
    co_return true;
  }
  Task<bool> create_pair(unsigned q, unsigned size, unsigned vector = 0, unsigned prio = 0) {
    if (!vector) vector = q;
    if (!co_await create_cq(q, size, vector)) co_return false;
    co_return co_await create_sq(q, size, q, prio);
  }

  // MSI-X table entry, unmasked
  Task<> setup_msix(unsigned v, bool unmask = true) {
    co_await bar.write(0x2000 + 16 * v, (uint32_t)(MSIX_BASE + 4 * v));
    co_await bar.write(0x2004 + 16 * v, 0);
    co_await bar.write(0x2008 + 16 * v, 0x1000 + v);
    msix_data[v] = 0x1000 + v;
    if (unmask) co_await bar.write(0x200c + 16 * v, 0);
  }

  // Bring up: firmware settings, admin queues, CC.EN and CSTS.RDY
  Task<bool> enable(unsigned asize = 32, unsigned ams = 0, unsigned iosqes = 6, unsigned iocqes = 4) {
    quiet_from = UINT64_MAX;
    clear_from = UINT64_MAX;
    coal_restart();
    ref.mb.clear();
    ref.iosqes = iosqes;
    ref.iocqes = iocqes;
    fw_stopped = false;
    HostSq& s = sq[0];
    HostCq& c = cq[0];
    s = HostSq{};
    c = HostCq{};
    s.base = SQ_REGION;
    s.size = asize;
    s.arrived.assign(asize, false);
    c.base = CQ_REGION;
    c.size = asize;
    c.ien = true;
    for (uint64_t i = 0; i < 16ull * asize; i += 4096)
      host.mem.write(c.base + i, std::vector<uint8_t>(4096).data(), 4096);
    co_await bar.write(R_AQA, (asize - 1) | (asize - 1) << 16);
    co_await bar.write(R_ASQ, (uint32_t)s.base);
    co_await bar.write(R_ASQ + 4, (uint32_t)(s.base >> 32));
    co_await bar.write(R_ACQ, (uint32_t)c.base);
    co_await bar.write(R_ACQ + 4, (uint32_t)(c.base >> 32));
    co_await setup_msix(0);
    co_await bar.write(R_CC, 1 | iosqes << 16 | iocqes << 20 | ams << 11);
    uint64_t t0 = now;
    for (;;) {
      uint32_t csts = co_await bar.read(R_CSTS);
      if (csts & 1) break;
      if (now - t0 > 20000) {
        fail("CSTS.RDY did not rise after CC.EN");
        co_return false;
      }
      co_await cycles(20);
    }
    s.exists = c.exists = true;
    co_return true;
  }

  // CC.EN to 0 and wait for CSTS.RDY to fall
  Task<bool> disable() {
    uint32_t cc = co_await bar.read(R_CC);
    co_await bar.write(R_CC, cc & ~1u);
    uint64_t t0 = now;
    for (;;) {
      uint32_t csts = co_await bar.read(R_CSTS);
      if (!(csts & 1)) break;
      if (now - t0 > 200000) {
        fail("CSTS.RDY did not fall after CC.EN cleared");
        co_return false;
      }
      co_await cycles(50);
    }
    forget_controller_state(false);
    co_return true;
  }

  // Shutdown notification, 1 normal or 2 abrupt; waits for SHST complete
  Task<bool> shutdown(unsigned shn) {
    uint32_t cc = co_await bar.read(R_CC);
    co_await bar.write(R_CC, (cc & ~(3u << 14)) | shn << 14);
    uint64_t t0 = now;
    for (;;) {
      uint32_t csts = co_await bar.read(R_CSTS);
      if (((csts >> 2) & 3) == 2) break;
      if (now - t0 > 300000) {
        fail("CSTS.SHST did not reach complete");
        co_return false;
      }
      co_await cycles(50);
    }
    co_return true;
  }

  // A host that reads a CQ with IEN set only after a message on its vector,
  // and polls the others every reap_poll cycles
  bool reap_on_msix = false;
  uint64_t reap_poll = 20000;
  bool msix_says(unsigned q) {
    HostCq& h = cq[q];
    if (h.ien && msix_count[h.vector] != reap_msix_seen_[q]) {
      reap_msix_seen_[q] = msix_count[h.vector];
      reap_polled_[q] = now;
      return true;
    }
    if (now - reap_polled_[q] < reap_poll) return false;
    reap_polled_[q] = now;
    return true;
  }

  // Host reaper: consumes posted entries and rings CQ head doorbells
  Task<> reaper() {
    unsigned gen = reset_gen;
    for (;;) {
      co_await cycles(1);
      if (gen != reset_gen) gen = reset_gen;
      for (unsigned q = 0; q < NUM_QUEUES; q++) {
        HostCq& h = cq[q];
        // Messages that came while nothing was left to read are used up
        if (reap_on_msix && h.exists && h.reaped == h.posted) reap_msix_seen_[q] = msix_count[h.vector];
        if (!h.exists || !h.reap || h.reaped == h.posted) continue;
        if (reap_on_msix && !msix_says(q)) continue;
        unsigned n = 0;
        while (h.reaped < h.posted) {
          uint32_t dw3 = host.mem.rd32(h.base + 16ull * h.head + 12);
          if (((dw3 >> 16) & 1) != h.phase) {
            fail("CQ %u entry %u phase %u in memory, host expects %u", q, h.head, (dw3 >> 16) & 1, h.phase);
            break;
          }
          h.head = (h.head + 1) % h.size;
          if (h.head == 0) h.phase = !h.phase;
          h.reaped++;
          n++;
        }
        if (n) bar.post(0x1004 + 8 * q, h.head);
      }
    }
  }

  // ------------------------------------------------------------------
  // Firmware model
  // ------------------------------------------------------------------
  Task<> fw_init() {
    co_await apb.write(F_EVT_ENABLE, (1u << EV_COUNT) - 1);
    co_await apb.write(F_SLOT_BASE_LO, (uint32_t)SLOT_BASE);
    co_await apb.write(F_SLOT_BASE_HI, (uint32_t)(SLOT_BASE >> 32));
    for (unsigned n = 0; n < 32; n++) {
      co_await apb.write(F_NS + 16 * n, (uint32_t)ns[n].size);
      co_await apb.write(F_NS + 16 * n + 4, (uint32_t)(ns[n].size >> 32));
      co_await apb.write(F_NS + 16 * n + 8, (ns[n].active ? 1 : 0) | (ns[n].blk4k ? 2 : 0));
    }
    // Coalescing off for every vector, so each CQE gets its own message
    for (unsigned k = 0; k < 5; k++) co_await apb.write(F_VEC_CD + 4 * k, 0xffffffffu);
  }

  Task<> fw_loop() {
    for (;;) {
      unsigned gen = reset_gen;
      co_await until([this, gen] { return top->fw_irq_o || gen != reset_gen; });
      if (gen != reset_gen) continue;
      uint32_t s = co_await apb.read(F_EVT_STATUS) & fw_evt_mask;
      if (!s || gen != reset_gen) {
        co_await cycles(4);
        continue;
      }
      if (s & 1u << EV_INV_DB) dberr_info.push_back(co_await apb.read(F_DBERR_INFO));
      if (s & 1u << EV_MB_REFUSED) {
        uint32_t word = co_await apb.read(F_MB_REFUSE);
        mb_refuse_words.push_back(word);
        if (!mb_refusals_ok) fail("mailbox request refused for a tag firmware does not own, MB_REFUSE %08x", word);
        co_await apb.write(F_MB_REFUSE, MB_REFUSE_VALID);
      }
      co_await apb.write(F_EVT_STATUS, s);
      for (unsigned b = 0; b < EV_COUNT; b++)
        if ((s >> b) & 1) evt_count[b]++;
      if (s & 1u << EV_XFER_DONE) {
        for (;;) {
          uint32_t d = co_await apb.read(F_XFER_DONE);
          if (!(d >> 31)) break;
          TB_CHECK(!((d >> 30) & 1) || xfer_errors_ok, "transfer of tag %u done with an error", d & 1023);
          xfer_done.push_back(d);
        }
      }
      if ((s & 1u << EV_ADMIN) && !fw_stopped) {
        for (;;) {
          uint32_t p = co_await apb.read(F_MB_POP);
          if (!(p >> 31) || gen != reset_gen) break;
          sched().spawn(fw_admin(p & 1023));
        }
      }
      // Every CQE and MSI-X write handed to the host interface before the
      // reset began has been answered by the time the reset is quiet
      if (s & 1u << EV_RESET_QUIET) quiet_from = std::min(quiet_from, now);
      if ((s & 1u << EV_RESET_QUIET) && fw_auto_ack_reset) co_await apb.write(F_CTL_ACK, 1);
      if ((s & 1u << EV_SHUTDOWN_QUIET) && fw_auto_ack_shutdown) co_await apb.write(F_CTL_ACK, 2);
    }
  }

  // One transfer request, once fewer than four are outstanding
  Task<bool> fw_xfer(unsigned tag, uint64_t addr, size_t offset, size_t len, size_t total, bool h2c, unsigned epoch) {
    for (;;) {
      co_await fw_lock();
      if (epoch != fw_epoch) {
        fw_busy = false;
        co_return false;
      }
      if (xfer_requested - xfer_done.size() < 4) break;
      fw_busy = false;
      co_await until([this] { return xfer_requested - xfer_done.size() < 4; });
    }
    co_await apb.write(F_XFER_ADDR_LO, (uint32_t)addr);
    co_await apb.write(F_XFER_ADDR_HI, (uint32_t)(addr >> 32));
    co_await apb.write(F_XFER_OFFSET, (uint32_t)offset);
    co_await apb.write(F_XFER_TOTAL, (uint32_t)total);
    // A pin reset ends the writes above at once, and the tag is gone with it
    if (epoch != fw_epoch) {
      fw_busy = false;
      co_return false;
    }
    auto op = apb.push(true, F_XFER_CTRL, tag | (uint32_t)len << 13 | (h2c ? 1u << 31 : 0));
    co_await until([op = op.get()] { return op->done; });
    fw_busy = false;
    if (epoch != fw_epoch) co_return false;
    // Once a reset has been acknowledged the clear may have dropped the tag
    if (op->err && ref.mb.unsure) co_return false;
    if (op->err) {
      fail("XFER_CTRL of tag %u offset %zu length %zu refused", tag, offset, len);
      co_return false;
    }
    xfer_requested++;
    co_return true;
  }

  Task<> fw_lock() {
    co_await until([this] { return !fw_busy; });
    fw_busy = true;
  }

  // Stop taking admin commands from the mailbox, at the start of a reset
  void fw_stop() {
    fw_stopped = true;
    fw_epoch++;
  }

  // A completion refused while four are queued is sent again once one has
  // gone. Firmware cannot tell that refusal from one for a tag it does not
  // own, so it trusts its own record of the tags it owns. Under heavy I/O on
  // a slow host a transfer, and the completions queued behind it, can wait
  // for tens of thousands of cycles, so the bound is long.
  Task<> fw_complete(unsigned tag, unsigned status, uint32_t dw0, unsigned epoch = ~0u) {
    unsigned gen = reset_gen;
    uint64_t first = now;
    for (;;) {
      co_await fw_lock();
      if ((epoch != ~0u && epoch != fw_epoch) || gen != reset_gen) {
        fw_busy = false;
        co_return;
      }
      co_await apb.write(F_CPL_DW0, dw0);
      if ((epoch != ~0u && epoch != fw_epoch) || gen != reset_gen) {
        fw_busy = false;
        co_return;
      }
      auto op = apb.push(true, F_CPL_CTRL, tag | status << 17);
      co_await until([op = op.get()] { return op->done; });
      fw_busy = false;
      bool stale = (epoch != ~0u && epoch != fw_epoch) || gen != reset_gen;
      if (!op->err || stale || !ref.mb.owns(tag)) co_return;
      if (now - first > 400000) {
        fail("CPL_CTRL for owned tag %u refused for %" PRIu64 " cycles", tag, now - first);
        std::string xfers;
        for (unsigned x : ref.mb.xfers) xfers += " " + std::to_string(x);
        note("%u completions without a CQE, transfers of tags%s without a done event read, %zu host reads open",
             ref.mb.cpl_open, xfers.c_str(), host.reads_outstanding());
        co_return;
      }
      co_await cycles(32);
    }
  }

  // One admin command in the mailbox
  Task<> fw_admin(unsigned tag) {
    unsigned epoch = fw_epoch;
    if (fw_stopped) co_return;
    co_await fw_lock();
    co_await apb.write(F_MB_SEL, tag);
    uint32_t dw[16];
    for (int i = 0; i < 16; i++) dw[i] = co_await apb.read(F_SQE + 4 * i);
    fw_busy = false;
    if (epoch != fw_epoch) co_return;
    unsigned opc = dw[0] & 0xff;
    unsigned q = dw[10] & 0xffff;
    switch (opc) {
      case 0x06: {
        // Identify: the structure goes out from the firmware scratch area
        unsigned cns = dw[10] & 0xff;
        uint64_t src = FW_SCRATCH + 4096ull * (tag % 64);
        for (unsigned i = 0; i < 4096; i++) buf.mem.set(src + i, FwPolicy::identify_byte(cns, i));
        // Through the same queue limit as every other transfer request
        if (!co_await fw_xfer(tag, src, 0, 4096, 4096, false, epoch)) co_return;
        co_await fw_complete(tag, ST_OK, 0, epoch);
        break;
      }
      case 0x02:
      case 0x11: {
        // Get Log Page and Firmware Image Download move their data in several
        // transfer requests, and the completion is queued right behind the
        // last one
        bool h2c = opc == 0x11;
        size_t len = h2c ? 4ull * ((dw[10] & 0xffffu) + 1) : 4ull * ((dw[10] >> 16 | (dw[11] & 0xffff) << 16) + 1);
        uint64_t base = FW_SCRATCH + 0x1000000ull + 0x100000ull * (tag % 16);
        if (!h2c)
          for (size_t i = 0; i < len; i++) buf.mem.set(base + i, FwPolicy::log_byte(dw[10] & 0xff, i));
        size_t at = 0;
        for (unsigned k = 0; at < len; k++) {
          size_t piece = std::min<size_t>(FwPolicy::PIECES[k % std::size(FwPolicy::PIECES)], 4096 - at % 4096);
          piece = std::min(piece, len - at);
          if (!co_await fw_xfer(tag, base + at, at, piece, len, h2c, epoch)) co_return;
          at += piece;
        }
        if (h2c) {
          fw_image_base = base;
          fw_image_len = len;
        }
        co_await fw_complete(tag, ST_OK, 0, epoch);
        break;
      }
      case 0x09: {
        unsigned fid = dw[10] & 0xff;
        uint32_t dw0 = 0;
        if (fid == 0x01) co_await apb.write(F_ARB, dw[11]);
        if (fid == 0x08) co_await apb.write(F_COAL, dw[11] & 0xffff);
        if (fid == 0x07) dw0 = FwPolicy::NUM_QUEUES_DW0;
        co_await fw_complete(tag, ST_OK, dw0, epoch);
        break;
      }
      case 0x0a: {
        unsigned fid = dw[10] & 0xff;
        co_await fw_complete(tag, ST_OK, fid == 0x07 ? FwPolicy::NUM_QUEUES_DW0 : 0, epoch);
        break;
      }
      case 0x00:
      case 0x04: {
        uint32_t cfg_addr = opc == 0x00 ? f_sq(q, QF_CFG) : f_cq(q, QF_CFG);
        uint32_t cfg = (q && q < NUM_QUEUES) ? co_await apb.read(cfg_addr) : 0;
        if (!((cfg >> 16) & 1)) {
          co_await fw_complete(tag, ST_INVALID_QID, 0, epoch);
          break;
        }
        co_await apb.write(cfg_addr, cfg & ~(1u << 16));
        if (opc == 0x00) {
          for (;;) {
            uint32_t o = co_await apb.read(f_sq(q, QF_OUTSTANDING));
            if (o == 0) break;
            if (epoch != fw_epoch) co_return;
            co_await cycles(16);
          }
        }
        co_await fw_complete(tag, ST_OK, 0, epoch);
        break;
      }
      case 0x08: {
        unsigned asq = dw[10] & 0xffff, acid = dw[10] >> 16;
        if (asq == 0) {
          co_await fw_complete(tag, ST_OK, 1, epoch);
          break;
        }
        co_await until([this] { return abort_free_ != 0; });
        unsigned slot = __builtin_ctz(abort_free_);
        abort_free_ &= ~(1u << slot);
        co_await apb.write(f_abort_id(slot), acid | asq << 16);
        co_await apb.write(f_abort_ctrl(slot), 1);
        uint32_t st = 0;
        for (;;) {
          st = co_await apb.read(f_abort_ctrl(slot));
          if (st & 2) break;
          if (epoch != fw_epoch) {
            abort_free_ |= 1u << slot;
            co_return;
          }
          co_await cycles(16);
        }
        co_await apb.write(f_abort_ctrl(slot), 2);
        abort_free_ |= 1u << slot;
        co_await fw_complete(tag, ST_OK, (st & 4) ? 0 : 1, epoch);
        break;
      }
      case 0x0c:
        co_await apb.write(F_MB_HOLD, tag | 1u << 31);
        if (epoch == fw_epoch) held_tags.push_back(tag);
        break;
      default:
        co_await fw_complete(tag, ST_INVALID_OPCODE, 0, epoch);
    }
  }

  // Finish one held Asynchronous Event Request
  Task<> fw_release_aer() {
    if (held_tags.empty()) co_return;
    unsigned tag = held_tags.front();
    held_tags.erase(held_tags.begin());
    co_await apb.write(F_MB_HOLD, tag);
    co_await fw_complete(tag, ST_OK, 0);
  }

  // Misused tags: one transfer or completion request at a time for a tag
  // firmware does not hold, between the requests of the real work
  Task<> fw_misuse() {
    while (misuse_gap && !log().failed) {
      co_await cycles(urand(1, 2 * misuse_gap));
      co_await fw_lock();
      unsigned gen = reset_gen;
      unsigned kind = urand(0, 4);
      bool cpl = kind < 2, hold = kind == 4;
      uint32_t word;
      if (hold) {
        word = chance(0.5) ? 1u << 31 : 0;
      } else if (cpl) {
        co_await apb.write(F_CPL_DW0, 0xbad00000u | (uint32_t)urand(0, 0xfffff));
        word = MISUSE_STATUS << 17;
      } else {
        unsigned len = 4 * (unsigned)urand(1, 1024), offset = 4 * (unsigned)urand(0, (4096 - len) / 4);
        uint64_t addr = FW_STALE + 4096 * urand(0, FW_STALE_SIZE / 4096 - 1) + urand(0, 4096 - len) / 4 * 4;
        co_await apb.write(F_XFER_ADDR_LO, (uint32_t)addr);
        co_await apb.write(F_XFER_ADDR_HI, (uint32_t)(addr >> 32));
        co_await apb.write(F_XFER_OFFSET, offset + 4096 * (unsigned)urand(0, 3));
        co_await apb.write(F_XFER_TOTAL, 4096 * 4);
        word = len << 13 | (chance(0.5) ? 1u << 31 : 0);
      }
      auto op = apb.push(true, hold ? F_MB_HOLD : cpl ? F_CPL_CTRL : F_XFER_CTRL, word);
      op->on_start = [this](RegOp& r) { r.data |= misuse_tag(); };
      co_await until([op = op.get()] { return op->done; });
      fw_busy = false;
      // An access cut short by rst_ni was never answered
      if (gen != reset_gen) continue;
      misuse_sent++;
      misuse_refused += op->err;
      // The scoreboard checks the held count against the marks it knows
      if (hold) co_await apb.read(F_MB_STATUS);
    }
  }
  static constexpr uint32_t MISUSE_STATUS = 0x75a;  // vendor specific, no command expects it

  // Picked as the request reaches the bus, so every older access, MB_POP
  // reads included, is already in the model
  unsigned misuse_tag() {
    std::vector<unsigned> free;
    for (unsigned t = 0; t < RefMailbox::ADMIN_TAGS; t++)
      if (!ref.mb.owned[t]) free.push_back(t);
    if (free.empty()) return (unsigned)urand(RefMailbox::ADMIN_TAGS, 1023);
    unsigned tag = free[urand(0, free.size() - 1)];
    (ref.mb.popped[tag] ? misuse_done_tags : misuse_fresh_tags)++;
    return tag;
  }

  // ------------------------------------------------------------------
  // Scoreboards
  // ------------------------------------------------------------------
  // Every mailbox access answered on APB, against the tag ownership rule
  void on_apb_done(const RegOp& op) {
    if (op.write && !op.err &&
        (op.addr == F_COAL || op.addr == F_COAL_TICK || (op.addr >= F_VEC_CD && op.addr < F_VEC_CD + 20)))
      ref.coal.setting(op.addr, op.data, op.finished);
    RefMailbox& m = ref.mb;
    MbRequest request = op.addr == F_XFER_CTRL ? MB_REQ_XFER : op.addr == F_CPL_CTRL ? MB_REQ_CPL : MB_REQ_HOLD;
    if (op.write && (op.addr == F_XFER_CTRL || op.addr == F_CPL_CTRL || op.addr == F_MB_HOLD)) {
      static const char* const names[] = {"", "XFER_CTRL", "CPL_CTRL", "MB_HOLD"};
      MbAnswer want = request == MB_REQ_XFER ? m.xfer(op.data)
                      : request == MB_REQ_CPL  ? m.cpl(op.data)
                                               : m.hold(op.data);
      if (!want.either)
        TB_CHECK(want.refused() == op.err, "%s %08x for tag %u %s, expected %s (cause %u)", names[request], op.data,
                 op.data & 1023, op.err ? "refused" : "taken", want.refused() ? "refused" : "taken", want.cause);
      m.answered(request, op.data, op.err);
      (op.err ? mb_refused : mb_taken)++;
      return;
    }
    if (op.err) return;
    if (!op.write && op.addr == F_MB_POP && (op.rdata >> 31)) {
      unsigned tag = op.rdata & 1023;
      if (tag >= RefMailbox::ADMIN_TAGS) {
        fail("MB_POP handed out tag %u", tag);
        return;
      }
      TB_CHECK(!m.owned[tag], "MB_POP handed out tag %u, which firmware still owns", tag);
      m.pop(tag);
    } else if (op.write && op.addr == F_XFER_OFFSET) {
      m.offset = op.data & 0x3ffffc;
    } else if (!op.write && op.addr == F_MB_STATUS && !m.unsure) {
      TB_CHECK(((op.rdata >> 16) & 0x7ff) == m.marks(), "MB_STATUS %08x with %u tags marked by MB_HOLD", op.rdata,
               m.marks());
    } else if (!op.write && op.addr == F_XFER_DONE && (op.rdata >> 31)) {
      unsigned want = m.xfers.empty() ? 1024 : m.xfers.front();
      TB_CHECK(m.done(op.rdata & 1023), "done event %08x, the oldest transfer taken is for tag %u", op.rdata, want);
    } else if (op.write && op.addr == F_CTL_ACK && (op.data & 1)) {
      m.acknowledged();
    } else if (!op.write && op.addr == F_MB_REFUSE) {
      if (!m.refuse_unknown)
        TB_CHECK(op.rdata == m.refuse_word(), "MB_REFUSE reads %08x, expected %08x after %zu refusals", op.rdata,
                 m.refuse_word(), m.refusals.size());
    } else if (op.write && op.addr == F_MB_REFUSE && (op.data >> 31)) {
      m.refusals.clear();
      m.refuse_unknown = false;
    } else if (!op.write && op.addr == F_EVT_STATUS) {
      bool bit = (op.rdata >> EV_MB_REFUSED) & 1;
      if (!m.event_unknown)
        TB_CHECK(bit == m.event, "EVT_STATUS %08x, refusal event expected %u", op.rdata, m.event);
    } else if (op.write && op.addr == F_EVT_STATUS && ((op.data >> EV_MB_REFUSED) & 1)) {
      m.event = m.event_unknown = false;
    }
  }

  // A cancel-one covers every read descriptor of its command, and the
  // command completes only after the cancel has been taken
  void check_cancel_one() {
    if (!top->be_cancel_valid_o || !top->be_cancel_ready_i || ((top->be_cancel_o >> 10) & 1)) return;
    auto it = tag_cmd_.find(top->be_cancel_o & 1023);
    if (it != tag_cmd_.end() && !it->second->done) cancelled_[it->first] = it->second;
  }

  // Nothing may touch the buffer range of requests that must be refused
  void check_stale_buffer() {
    auto stale = [](uint64_t a) { return a >= FW_STALE && a < FW_STALE + FW_STALE_SIZE; };
    if (top->m_buf_arvalid_o && stale(top->m_buf_araddr_o) && !stale_reported_) {
      stale_reported_ = true;
      fail("buffer read of %" PRIx64 " from a request that should have been refused", (uint64_t)top->m_buf_araddr_o);
    }
    if (top->m_buf_awvalid_o && stale(top->m_buf_awaddr_o) && !stale_reported_) {
      stale_reported_ = true;
      fail("buffer write of %" PRIx64 " from a request that should have been refused", (uint64_t)top->m_buf_awaddr_o);
    }
  }

  int sq_of_addr(uint64_t a) const {
    if (a < SQ_REGION || a >= SQ_REGION + REGION_SIZE) return -1;
    for (unsigned q = 0; q < NUM_QUEUES; q++)
      if (sq[q].size && a >= sq[q].base && a < sq[q].base + 64ull * sq[q].size) return q;
    return -2;
  }
  int cq_of_addr(uint64_t a) const {
    if (a < CQ_REGION || a >= CQ_REGION + REGION_SIZE) return -1;
    for (unsigned q = 0; q < NUM_QUEUES; q++)
      if (cq[q].size && a >= cq[q].base && a < cq[q].base + 16ull * cq[q].size) return q;
    return -2;
  }
  static unsigned dist(unsigned from, unsigned to, unsigned size) { return (to + size - from) % size; }

  void on_host_ar(const HostRead& r) {
    progress++;
    int q = sq_of_addr(r.addr);
    if (q >= 0) {
      HostSq& s = sq[q];
      TB_CHECK((r.addr & 63) == 0 && (r.len & 1), "SQE read of SQ %d not whole entries: %" PRIx64 " len %u", q, r.addr,
               r.len);
      unsigned idx = (r.addr - s.base) / 64, n = (r.len + 1) / 2;
      unsigned avail = dist(s.arrived_head, s.rung_tail, s.size);
      for (unsigned i = 0; i < n; i++) {
        unsigned e = (idx + i) % s.size;
        TB_CHECK(dist(s.arrived_head, e, s.size) < avail, "SQ %d entry %u read beyond the rung tail %u", q, e,
                 s.rung_tail);
      }
      s.last_sqe_ar = now;
      sqe_reads_[q].push_back({r.ar_seq, false});
      sqe_read_sq_[r.ar_seq] = q;
      sq_event();
      if (on_sqe_read) on_sqe_read(q, n, now);
      if (s.db_waiting) {
        s.db_latency.push_back(now - s.db_cycle);
        s.db_waiting = false;
      }
      return;
    }
    TB_CHECK(q == -1, "host read %" PRIx64 " in the SQ region outside every SQ", r.addr);
    if (r.addr >= LIST_REGION && r.addr < LIST_REGION + REGION_SIZE) {
      TB_CHECK(page_owner_.count(r.addr & ~4095ull), "PRP list read %" PRIx64 " of no outstanding command", r.addr);
      return;
    }
    if (r.addr >= SGL_REGION && r.addr < SGL_REGION + REGION_SIZE) {
      check_segment_read(r);
      return;
    }
    if (r.addr >= DATA_REGION && r.addr < DATA_REGION + REGION_SIZE) {
      auto it = page_owner_.find(r.addr & ~4095ull);
      TB_CHECK(it != page_owner_.end() && !it->second->c2h, "host data read %" PRIx64 " of no outstanding write",
               r.addr);
      if (it != page_owner_.end() && it->second->sgl) check_sgl_data_read(*it->second, r);
      return;
    }
    fail("host read %" PRIx64 " outside every region", r.addr);
  }


  // A segment read covers whole beats of one segment that the walk reaches,
  // starts on a descriptor and never crosses a 512-byte boundary. The beats
  // may reach 16 bytes past either end of the segment.
  void check_segment_read(const HostRead& r) {
    auto it = page_owner_.find(r.addr & ~4095ull);
    if (it == page_owner_.end() || !it->second->sgl) {
      fail("SGL segment read %" PRIx64 " of no outstanding command", r.addr);
      return;
    }
    Cmd& c = *it->second;
    uint64_t end = (r.addr & ~31ull) + 32ull * (r.len + 1);
    TB_CHECK((r.addr & 15) == 0, "SGL segment read %" PRIx64 " of CID %u not on a descriptor", r.addr, c.cid);
    TB_CHECK((r.addr >> 9) == ((end - 1) >> 9), "SGL segment read %" PRIx64 " of %u beats crosses 512 bytes", r.addr,
             r.len + 1);
    const SglSegment* seg = nullptr;
    for (const SglSegment& g : c.segments)
      if (r.addr >= (g.addr & ~31ull) && r.addr < g.addr + g.len && end <= ((g.addr + g.len + 31) & ~31ull)) seg = &g;
    if (!seg) {
      fail("SGL segment read %" PRIx64 " of %u beats outside every segment the walk of CID %u reaches", r.addr,
           r.len + 1, c.cid);
      return;
    }

    // From the start of the segment and in address order. A read ends on a
    // beat, so the next one may start a descriptor before that.
    auto [last, first] = c.segment_read_end.try_emplace(seg->addr, 0);
    uint64_t lo = first ? seg->addr & ~31ull : last->second - 16;
    uint64_t hi = first ? seg->addr : last->second;
    TB_CHECK(r.addr >= lo && r.addr <= hi,
             "SGL segment read %" PRIx64 " of CID %u out of order, the next read of the segment at %" PRIx64
             " starts at %" PRIx64 " to %" PRIx64,
             r.addr, c.cid, seg->addr, lo, hi);
    last->second = end;
  }

  // A data read stays inside the needed part of one data block
  void check_sgl_data_read(const Cmd& c, const HostRead& r) {
    const SglPiece* p = c.sgl_piece(r.addr);
    if (!p) {
      fail("host data read %" PRIx64 " outside the needed data of CID %u", r.addr, c.cid);
      return;
    }
    uint64_t end = (r.addr & ~31ull) + 32ull * (r.len + 1);
    TB_CHECK(end <= ((p->addr + p->len + 31) & ~31ull),
             "host data read %" PRIx64 " of %u beats runs past the needed part of its data block (CID %u, %zu bytes at %" PRIx64 ")",
             r.addr, r.len + 1, c.cid, p->len, p->addr);
  }

  void on_host_rdone(const HostRead& r) {
    progress++;
    sqe_read_done(r.ar_seq);
    int q = sq_of_addr(r.addr);
    if (q < 0) return;
    HostSq& s = sq[q];
    unsigned idx = (r.addr - s.base) / 64, n = (r.len + 1) / 2;
    for (unsigned i = 0; i < n; i++) s.arrived[(idx + i) % s.size] = true;
    while (s.arrived[s.arrived_head]) {
      s.arrived[s.arrived_head] = false;
      s.arrived_head = (s.arrived_head + 1) % s.size;
      s.fetched++;
    }
  }

  void on_bar_write(const RegOp& op) {
    uint32_t a = op.addr;
    if (a >= 0x1000 && a < 0x1000 + 8 * NUM_QUEUES) {
      unsigned q = (a - 0x1000) / 8;
      uint32_t value = op.data & 0xffff;
      if (a & 4) {
        HostCq& h = cq[q];
        if (h.exists && value < h.size && dist(h.head_seen, value, h.size) <= dist(h.head_seen, h.ctl_tail, h.size))
          h.head_seen = value;
      } else {
        sq_event();
        HostSq& s = sq[q];
        if (s.exists && value < s.size) {
          if (value != s.rung_tail && !s.db_waiting) {
            s.db_cycle = now;
            s.db_waiting = true;
          }
          s.rung_tail = value;
        }
      }
    } else if (a >= 0x2000 && a < 0x2000 + 16 * NUM_QUEUES) {
      unsigned v = (a - 0x2000) / 16;
      // A mask counts from its B response, an unmask from now
      if ((a & 15) != 12 || !(op.data & 1)) ref.msix.write(v, (a & 15) / 4, op.data, now);
      if ((a & 15) == 12) {
        if ((op.data & 1) && !msix_masked[v]) msix_mask_at[v] = now;
        msix_masked[v] = op.data & 1;
      }
    }
  }

  void on_be_desc(const BeDesc& d) {
    progress++;
    // Find the command by namespace and block range, since a tag can be
    // reused before the CQE of its previous command is seen on the bus.
    // Flushes of one namespace cannot be told apart, so any without a
    // descriptor will do. A DSM is found by its range list in the slot.
    CmdP c, near, weak;
    for (unsigned q = 1; q < NUM_QUEUES && !c; q++)
      for (auto& [cid, x] : sq[q].out) {
        unsigned opc = x->opcode();
        bool all = x->dw[1] == 0xffffffffu;
        bool hit = false;
        if (d.op == BE_FLUSH) {
          hit = opc == 0x00 && all == d.all_ns && (all || x->dw[1] - 1 == d.ns);
          if (hit && !near) near = x;
          hit = hit && !x->descs;
        } else if (d.op == BE_DSM) {
          hit = opc == 0x09 && !x->descs && x->dw[1] - 1 == d.ns;
          if (hit && !near) near = x;
          hit = hit && dsm_matches(*x, d);
        } else {
          unsigned want = d.op == BE_READ ? 0x02 : d.op == BE_WRITE ? 0x01 : 0x08;
          hit = opc == want && x->dw[1] - 1 == d.ns && d.lba >= x->slba() && d.lba <= x->slba() + x->nlb();
          // A command that must fail decode is taken only when no other fits
          if (hit && fails_decode(*x)) {
            if (!weak) weak = x;
            hit = false;
          }
          // Two commands can cover the same block, so one whose chunk LBA
          // and NLB fit the descriptor is taken ahead of one that does not
          if (hit && !chunk_fits(*x, d)) {
            if (!near) near = x;
            hit = false;
          }
        }
        if (hit) {
          c = x;
          break;
        }
      }
    // A DSM whose fields are wrong is still reported against one of its kind
    bool flush_spare = !c && near && d.op == BE_FLUSH;
    if (!c) c = near;
    if (!c) c = weak;
    if (!c) {
      fail("back-end descriptor op %u tag %u all_ns %u ns %u lba %" PRIu64 " nlb %u matches no outstanding command",
           d.op, d.tag, d.all_ns, d.ns + 1, d.lba, d.nlb);
      return;
    }
    c->descs++;
    tag_cmd_[d.tag] = c;
    auto cancelled = cancelled_.find(d.tag);
    if (cancelled != cancelled_.end() && cancelled->second == c && d.op == BE_READ)
      fail("read descriptor of tag %u chunk %u after its cancel-one was taken", d.tag, d.chunk);
    unsigned opc = c->opcode();
    unsigned want_op = opc == 0x02   ? BE_READ
                       : opc == 0x01 ? BE_WRITE
                       : opc == 0x00 ? BE_FLUSH
                       : opc == 0x08 ? BE_WZ
                                     : BE_DSM;
    TB_CHECK(d.op == want_op, "descriptor op %u for opcode %02x", d.op, opc);
    if (d.op != BE_FLUSH) TB_CHECK(!d.all_ns, "descriptor op %u of CID %u has all_ns set", d.op, c->cid);
    if (d.op == BE_READ || d.op == BE_WRITE) {
      unsigned bs = ns[d.ns].bs(), per = 4096 / bs;
      uint64_t lba = c->slba() + (uint64_t)d.chunk * per;
      unsigned left = c->nlb() + 1 - d.chunk * per;
      unsigned nlb = std::min(per, left) - 1;
      TB_CHECK(d.lba == lba && d.nlb == nlb, "chunk %u of CID %u: lba %" PRIu64 " nlb %u, expected %" PRIu64 " nlb %u",
               d.chunk, c->cid, d.lba, d.nlb, lba, nlb);
      TB_CHECK(d.fua == ((c->dw[12] >> 30) & 1), "descriptor FUA %u", d.fua);
      if (d.op == BE_READ) read_slot_owner[d.slot] = c;
      return;
    }
    TB_CHECK(d.chunk == 0 && (c->descs == 1 || flush_spare),
             "CID %u opcode %02x: descriptor %u with chunk %u, expected one with chunk 0", c->cid, opc, c->descs,
             d.chunk);
    if (d.op == BE_WZ) {
      TB_CHECK(d.lba == c->slba() && d.nlb == c->nlb(), "write zeroes descriptor lba %" PRIu64 " nlb %u", d.lba, d.nlb);
      TB_CHECK(d.fua == ((c->dw[12] >> 30) & 1), "write zeroes descriptor FUA %u", d.fua);
    } else if (d.op == BE_DSM) {
      unsigned nr = c->dw[10] & 0xff, ad = (c->dw[11] >> 2) & 1;
      TB_CHECK(d.nlb == nr && d.fua == ad, "DSM descriptor nlb %u fua %u, expected NR %u AD %u", d.nlb, d.fua, nr, ad);
      // The range list is in the slot before the descriptor goes out
      uint64_t at = SLOT_BASE + 4096ull * d.slot;
      for (size_t i = 0; i < c->wdata.size(); i++)
        if (buf.mem.get(at + i) != c->wdata[i]) {
          fail("DSM CID %u range list byte %zu in slot %u is %02x, expected %02x", c->cid, i, d.slot,
               buf.mem.get(at + i), c->wdata[i]);
          break;
        }
    }
  }

  bool chunk_fits(const Cmd& c, const BeDesc& d) const {
    if (d.op == BE_WZ) return d.chunk == 0 && d.lba == c.slba() && d.nlb == c.nlb();
    unsigned per = 4096 / ns[d.ns].bs();
    uint64_t first = (uint64_t)d.chunk * per;
    if (first > c.nlb()) return false;
    unsigned nlb = (unsigned)std::min<uint64_t>(per, c.nlb() + 1 - first) - 1;
    return d.lba == c.slba() + first && d.nlb == nlb;
  }

  static bool fails_decode(const Cmd& c) {
    if (c.any_status) return false;
    unsigned e = c.exp_status;
    return e == ST_INVALID_OPCODE || e == ST_INVALID_FIELD || e == ST_INVALID_NS || e == ST_LBA_RANGE ||
           (e == ST_PRP_OFFSET && !c.list_entry_offset);
  }

  bool dsm_matches(const Cmd& c, const BeDesc& d) const {
    if (d.nlb != (c.dw[10] & 0xff) || d.fua != ((c.dw[11] >> 2) & 1)) return false;
    uint64_t at = SLOT_BASE + 4096ull * d.slot;
    for (size_t i = 0; i < c.wdata.size(); i++)
      if (buf.mem.get(at + i) != c.wdata[i]) return false;
    return true;
  }

  void on_host_write(const HostWrite& w) {
    progress++;
    uint64_t start = w.addr & ~31ull;
    // Byte list of the burst
    std::vector<std::pair<uint64_t, uint8_t>> bytes;
    for (size_t b = 0; b < w.data.size(); b++)
      for (int i = 0; i < 32; i++)
        if ((w.strb[b] >> i) & 1) bytes.push_back({start + 32 * b + i, w.data[b][i]});
    aw_log.push_back(w.aw_cycle);
    ref.msix.aw(w.aw_cycle);
    ref.coal.aw(w.aw_cycle);
    if (bytes.empty()) return;
    uint64_t a0 = bytes.front().first;

    bool quiet = w.aw_cycle >= quiet_from;
    if (msix_vector_of(a0) >= 0) {
      unsigned v = msix_vector_of(a0);
      TB_CHECK(!quiet || w.aw_cycle >= clear_from, "MSI-X write for vector %u issued after the reset went quiet",
               v);
      if (quiet && w.aw_cycle >= clear_from)
        TB_CHECK(msix_ref_checks ? ref.msix.releasing(v) : msix_held[v],
                 "MSI-X write for vector %u between the clear and the next enable, with no pending bit to release", v);
      // A message the host write queue had already taken may still go out
      // after the side band masks it, within the late limits counted from
      // the cycle after the edge that sampled the pins
      if (w.aw_cycle > 0 && msix_off_at(w.aw_cycle - 1) && w.aw_cycle >= msix_pins_at + mask_grace) {
        uint64_t s = msix_off_since(w.aw_cycle - 1) + 1;
        unsigned rank = aw_rank(s, w.aw_cycle);
        TB_CHECK(rank <= MSIX_LATE_HANDSHAKES &&
                     (w.aw_cycle <= s + MSIX_LATE_CYCLES || !awready_through(s, s + MSIX_LATE_CYCLES)),
                 "MSI-X message for vector %u on AW @%" PRIu64 ", handshake %u from cycle %" PRIu64
                 " after msix_fmask_i rose or msix_en_i fell",
                 v, w.aw_cycle, rank, s);
      }
      TB_CHECK(bytes.size() == 4 && (a0 & 3) == 0 && w.len == 0, "MSI-X write of %zu bytes in %u beats", bytes.size(),
               w.len + 1);
      uint32_t data = host.mem.rd32(a0);
      auto ready = [this](uint64_t from, uint64_t to) { return awready_through(from, to); };
      std::string wrong = ref.msix.message(v, w.aw_cycle, a0, data, ready);
      if (coal_checks) {
        std::string off = ref.coal.message(v, w.aw_cycle);
        TB_CHECK(off.empty(), "MSI-X coalescing: %s", off.c_str());
        if (!msix_ref_checks) {
          std::string late = ref.msix.late_limits(v, w.aw_cycle, ready);
          TB_CHECK(late.empty(), "MSI-X %s", late.c_str());
        }
      }
      if (msix_ref_checks) TB_CHECK(wrong.empty(), "MSI-X %s", wrong.c_str());
      if (on_msix_write) on_msix_write(v, w, a0, data);
      if (!msix_ref_checks)
        TB_CHECK(msix_data_ok ? msix_data_ok(v, data) : data == msix_data[v], "MSI-X vector %u data %x, expected %x",
                 v, data, msix_data[v]);
      if (msix_mask_race) {
        msix_count[v]++;
        if (on_msix) on_msix(v, w.aw_cycle);
        return;
      }
      TB_CHECK(!msix_masked[v] || w.aw_cycle < msix_mask_at[v] + mask_grace, "MSI-X message for masked vector %u", v);
      // The coalescing model judges this itself, and knows that a CQE just
      // ahead of a timer's message may have opened the next timer
      if (!coal_checks || ref.coal.vec[v].loose)
        TB_CHECK(msix_pending_cqe[v] > 0 || msix_held[v] || (msix_spare && msix_spare(v)),
                 "MSI-X message for vector %u with no CQE before it", v);
      if (coalescing && msix_covers_all && !msix_covers_all(v) && msix_pending_cqe[v]) {
        msix_pending_cqe[v]--;
      } else if (coalescing) {
        msix_pending_cqe[v] = 0;
        msix_held[v] = false;
      } else if (msix_pending_cqe[v]) {
        msix_pending_cqe[v]--;
      } else {
        msix_held[v] = false;
      }
      msix_count[v]++;
      if (on_msix) on_msix(v, w.aw_cycle);
      return;
    }
    int q = cq_of_addr(a0);
    if (q >= 0) {
      TB_CHECK(!quiet, "CQE written after the reset started");
      // One CQE per write, a single beat with the strobes of its own half
      TB_CHECK(bytes.size() == 16 && (a0 & 15) == 0 && w.len == 0, "CQ %d write of %zu bytes in %u beats at %" PRIx64,
               q, bytes.size(), w.len + 1, a0);
      TB_CHECK(host.mem.rd32(a0 + 4) == 0, "CQ %d entry at %" PRIx64 " has DW1 %08x", q, a0, host.mem.rd32(a0 + 4));
      uint64_t lo = coal_checks ? handed_over(w) : w.aw_cycle;
      for (size_t e = 0; e + 16 <= bytes.size(); e += 16) on_cqe(q, bytes[e].first, w.aw_cycle, lo);
      return;
    }
    TB_CHECK(q == -1, "host write %" PRIx64 " in the CQ region outside every CQ", a0);
    if (a0 >= DATA_REGION && a0 < DATA_REGION + REGION_SIZE) {
      const SglPiece* burst_piece = nullptr;
      for (auto& [a, v] : bytes) {
        auto it = page_owner_.find(a & ~4095ull);
        if (it == page_owner_.end() || !it->second->c2h) {
          fail("host data write %" PRIx64 " to no outstanding read", a);
          return;
        }
        Cmd& c = *it->second;
        data_bytes_[&c]++;
        if (c.sgl) {
          if (!sgl_write_ok(c, a, v, burst_piece)) return;
          continue;
        }
        size_t k = std::find(c.pages.begin(), c.pages.end(), a & ~4095ull) - c.pages.begin();
        int64_t i = (int64_t)(k * 4096 + (a & 4095)) - c.offset;
        if (i < 0 || (size_t)i >= c.len) {
          fail("host data write %" PRIx64 " outside the transfer of CID %u", a, c.cid);
          return;
        }
        if (c.exp_status == ST_OK && !c.any_status && (size_t)i < c.expect.size() && c.expect_known[i] &&
            v != c.expect[i]) {
          fail("CID %u byte %" PRId64 " written %02x, expected %02x", c.cid, i, v, c.expect[i]);
          return;
        }
      }
      return;
    }
    fail("host write %" PRIx64 " outside every region", a0);
  }

  // A byte written for an SGL read lies in the needed part of the data block
  // of its burst, before the chunk that needs a faulty descriptor, and holds
  // the model's data
  bool sgl_write_ok(const Cmd& c, uint64_t a, uint8_t v, const SglPiece*& burst_piece) {
    const SglPiece* p = c.sgl_piece(a);
    if (!p) {
      fail("host data write %" PRIx64 " outside the needed data of CID %u", a, c.cid);
      return false;
    }
    if (burst_piece && p != burst_piece) {
      fail("host data write burst of CID %u crosses from the data block at %" PRIx64 " into the one at %" PRIx64, c.cid,
           burst_piece->addr, p->addr);
      return false;
    }
    burst_piece = p;
    int64_t i = (int64_t)(p->at + (a - p->addr));
    if (c.sgl_fault_at != SIZE_MAX && (size_t)i >= c.sgl_fault_at / 4096 * 4096) {
      fail("CID %u byte %" PRId64 " written, in or past the chunk that needs the descriptor at fault (byte %zu)", c.cid,
           i, c.sgl_fault_at);
      return false;
    }
    if ((size_t)i < c.expect.size() && c.expect_known[i] && v != c.expect[i]) {
      fail("CID %u byte %" PRId64 " written %02x, expected %02x", c.cid, i, v, c.expect[i]);
      return false;
    }
    return true;
  }

  // Function mask or MSI-X Enable off in a cycle
  std::map<uint64_t, bool> msix_off_changes_{{0, false}};
  bool msix_off_at(uint64_t c) const { return std::prev(msix_off_changes_.upper_bound(c))->second; }
  uint64_t msix_off_since(uint64_t c) const { return std::prev(msix_off_changes_.upper_bound(c))->first; }

  // AW handshake cycle of every host write, in order
  std::vector<uint64_t> aw_log;
  // Host AW handshakes in cycles from to to, both included
  unsigned aw_rank(uint64_t from, uint64_t to) const {
    return std::upper_bound(aw_log.begin(), aw_log.end(), to) - std::lower_bound(aw_log.begin(), aw_log.end(), from);
  }
  // AWREADY as the edges of each cycle saw it
  std::map<uint64_t, bool> awready_changes_{{0, false}};
  bool awready_through(uint64_t from, uint64_t to) const {
    auto it = std::prev(awready_changes_.upper_bound(from));
    for (; it != awready_changes_.end() && it->first <= to; ++it)
      if (!it->second) return false;
    return true;
  }

  // Host write port busy (AWVALID or WVALID high) in cycles from to to - 1
  uint64_t port_busy(uint64_t from, uint64_t to) const {
    uint64_t end = busy_base_ + busy_sum_.size() - 1;
    from = std::clamp(from, busy_base_, end);
    to = std::clamp(to, from, end);
    return busy_sum_[to - busy_base_] - busy_sum_[from - busy_base_];
  }

  // Earliest cycle a CQE can have been handed to the host write queue. That
  // queue holds four writes that have not had their AW handshake, so it
  // took the CQE no earlier than the AW of the fourth write before it, and
  // no earlier than the start of the busy run of the port that led up to
  // its AWVALID (gaps of up to three cycles allowed). We allow four more
  // cycles for the path into the queue.
  uint64_t handed_over(const HostWrite& w) const {
    size_t n = aw_log.size();
    uint64_t floor = n >= 5 ? aw_log[n - 5] : 0;
    uint64_t start = w.presented;
    for (uint64_t c = w.presented; c > floor && c > busy_base_;) {
      c--;
      if (port_busy(c, c + 1))
        start = c;
      else if (start - c > 3)
        break;
    }
    start = std::max(start, floor);
    return start > 4 ? start - 4 : 0;
  }

  // Coalescing model after a reset or enable: nothing open, and masked
  // vectors known to have a clear pending bit or else either. Before the
  // coalescing checks start, every CQE owed its own message, so the MSI-X
  // model knows the bit.
  void coal_restart(bool hard = false) {
    ref.coal.clear(now, hard);
    for (unsigned v = 0; v < NUM_QUEUES; v++)
      if (!ref.msix.deliverable(v))
        ref.coal.start_masked(v, now, !hard && (ref.msix.pba(v) || ref.msix.vec[v].owed > 0));
  }

  // Turns the coalescing checks on from this cycle
  void coal_start() {
    coal_checks = true;
    busy_base_ = now;
    busy_sum_.assign(1, 0);
    coal_restart();
  }

  void on_cqe(unsigned q, uint64_t a, uint64_t aw_cycle, uint64_t handed) {
    HostCq& h = cq[q];
    unsigned idx = (a - h.base) / 16;
    uint32_t dw0 = host.mem.rd32(a), dw2 = host.mem.rd32(a + 8), dw3 = host.mem.rd32(a + 12);
    cqe_count++;
    TB_CHECK(h.exists, "CQE to CQ %u that does not exist", q);
    TB_CHECK(idx == h.ctl_tail, "CQ %u written at entry %u, tail is %u", q, idx, h.ctl_tail);
    TB_CHECK((h.ctl_tail + 1) % h.size != h.head_seen, "CQ %u written past the host head %u", q, h.head_seen);
    TB_CHECK(((dw3 >> 16) & 1) == h.ctl_phase, "CQ %u entry %u phase %u", q, idx, (dw3 >> 16) & 1);
    h.ctl_tail = (h.ctl_tail + 1) % h.size;
    if (h.ctl_tail == 0) h.ctl_phase = !h.ctl_phase;
    h.posted++;
    // Messages held back by a mask collapse into one pending bit
    if (h.ien) {
      ref.msix.cqe(h.vector, aw_cycle);
      if (coal_checks) {
        std::string off = ref.coal.cqe(h.vector, handed, aw_cycle);
        TB_CHECK(off.empty(), "MSI-X coalescing: %s", off.c_str());
      }
      if (coalescing)
        msix_pending_cqe[h.vector]++;
      else if (msix_masked[h.vector] || !top->msix_en_i || top->msix_fmask_i)
        msix_held[h.vector] = true;
      else
        msix_pending_cqe[h.vector]++;
    }

    unsigned sqid = dw2 >> 16, sqhd = dw2 & 0xffff, cid = dw3 & 0xffff, status = dw3 >> 17;
    if (sqid >= NUM_QUEUES || !sq[sqid].out.count(cid)) {
      fail("CQE on CQ %u for SQ %u CID %u that is not outstanding", q, sqid, cid);
      return;
    }
    HostSq& s = sq[sqid];
    CmdP c = s.out[cid];
    TB_CHECK(s.cqid == q, "CQE for SQ %u on CQ %u, bound to CQ %u", sqid, q, s.cqid);
    TB_CHECK(dist(s.last_sqhd, sqhd, s.size) <= dist(s.last_sqhd, s.arrived_head, s.size),
             "SQ %u SQHD %u passes the fetched head %u", sqid, sqhd, s.arrived_head);
    s.last_sqhd = sqhd;
    s.head = sqhd;
    c->status = status & 0x7ff;
    c->raw_status = status;
    c->dnr = (status >> 14) & 1;
    c->dw0 = dw0;
    c->sqhd = sqhd;
    c->completed = now;
    c->done = true;
    TB_CHECK(c->may_end(c->status), "SQ %u CID %u opcode %02x status %03x, expected %03x%s", sqid, cid, c->opcode(),
             c->status, c->exp_status, c->alt_status.empty() ? "" : " or another the model allows");
    if (c->check_dw0) TB_CHECK(dw0 == c->exp_dw0, "SQ %u CID %u DW0 %08x, expected %08x", sqid, cid, dw0, c->exp_dw0);
    if (on_cqe_seen) on_cqe_seen(q, *c, aw_cycle);
    // A flush done before its descriptor was matched takes that descriptor
    // from a twin that got it
    if (c->opcode() == 0x00 && !c->descs)
      for (unsigned k = 1; k < NUM_QUEUES && !c->descs; k++)
        for (auto& [id, y] : sq[k].out)
          if (y != c && y->opcode() == 0x00 && y->descs && y->dw[1] == c->dw[1]) {
            y->descs--;
            c->descs++;
            break;
          }

    // Data must be in place before the CQE, since writes post in order
    if (c->status == ST_OK && c->c2h && !c->expect.empty()) {
      for (size_t i = 0; i < c->len; i++) {
        if (!c->expect_known[i]) continue;
        uint8_t got = host.mem.get(c->host_addr(i));
        if (got != c->expect[i]) {
          fail("SQ %u CID %u data byte %zu is %02x at its CQE, expected %02x", sqid, cid, i, got, c->expect[i]);
          break;
        }
      }
    }
    if (c->status == ST_OK && c->opcode() == 0x01 && sqid != 0) {
      unsigned n = c->dw[1] - 1, bs = ns[n].bs();
      for (size_t i = 0; i < c->len; i++) {
        uint8_t got = be.block(n, c->slba() + i / bs)[i % bs];
        if (got != c->wdata[i]) {
          fail("SQ %u CID %u flash byte %zu is %02x at its CQE, expected %02x", sqid, cid, i, got, c->wdata[i]);
          break;
        }
      }
    }
    for (auto it = tag_cmd_.begin(); it != tag_cmd_.end();) {
      if (it->second == c) {
        unsigned tag = it->first;
        if (top->be_cancel_valid_o && !((top->be_cancel_o >> 10) & 1) && (top->be_cancel_o & 1023) == tag)
          fail("SQ %u CID %u completed while its cancel-one of tag %u was still waiting", sqid, cid, tag);
        cancelled_.erase(tag);
        auto r = rsp_cycle_.find(it->first);
        if (r != rsp_cycle_.end() && (c->opcode() == 0x01 || c->opcode() == 0x00 || c->opcode() == 0x08))
          cpl_latency.push_back(aw_cycle - r->second);
        it = tag_cmd_.erase(it);
      } else {
        ++it;
      }
    }
    if (sqid == 0 && c->opcode() != 0x01 && c->opcode() != 0x05 && !(c->dw[0] & 0xc000)) ref.mb.cqe();
    if (sqid == 0)
      ref.retire_admin(*c);
    else
      ref.retire_io(*c);
    for (uint64_t p : c->pages) {
      page_owner_.erase(p);
      free_page(p);
    }
    for (uint64_t p : c->list_pages) {
      page_owner_.erase(p);
      free_page(p);
      if (c->sgl)
        for (uint64_t b = p; b < p + 4096; b += 512) {
          host.bad_blocks.erase(b);
          ref.bad_blocks.erase(b);
        }
    }
    s.out.erase(cid);
    s.completed++;
    cmds_done++;
    progress++;
    if (c->on_done) c->on_done(*c);
  }

  // End of test: nothing lost, every peer answered
  Task<> drain(uint64_t limit = 400000) {
    uint64_t t0 = now;
    co_await until([this, t0, limit] { return !outstanding() || now - t0 > limit; });
    if (outstanding()) {
      for (unsigned q = 0; q < NUM_QUEUES; q++)
        for (auto& [cid, c] : sq[q].out) {
          fail("SQ %u CID %u opcode %02x never completed", q, cid, c->opcode());
          break;
        }
    }
    co_await until([this, t0, limit] { return (host.idle() && be.idle() && buf.idle()) || now - t0 > limit; });
    TB_CHECK(host.idle(), "host responses left unconsumed: %zu reads, %zu writes", host.reads_outstanding(),
             host.writes_outstanding());
    TB_CHECK(be.idle(), "back end has %zu descriptors unanswered", be.outstanding());
    TB_CHECK(buf.idle(), "buffer transactions left open");
    co_await coal_settle();
    if (strict_msix) {
      // A message may still wait behind a held AWREADY or B, so the 200
      // cycles count once the host write port has nothing left
      uint64_t t1 = now;
      co_await until([this, t1] {
        return (now - t1 >= 200 && host.idle() && !top->m_host_awvalid_o) || now - t1 > 20000;
      });
      for (unsigned v = 0; v < NUM_QUEUES; v++)
        TB_CHECK(msix_pending_cqe[v] == 0 && (!msix_held[v] || msix_masked[v]),
                 "vector %u has a CQE with no MSI-X after it", v);
    }
  }

  // Every vector's last message sent, or found overdue
  Task<> coal_settle(uint64_t limit = 600000) {
    if (!coal_checks) co_return;
    uint64_t t0 = now;
    co_await until([this, t0, limit] { return ref.coal.idle() || now - t0 > limit; });
    for (unsigned v = 0; v < NUM_QUEUES; v++)
      for (const auto& s : ref.coal.vec[v].states)
        if (!s.quiet()) {
          fail("MSI-X coalescing: vector %u still owes a message after %llu cycles", v, (unsigned long long)limit);
          break;
        }
    const CoalRef& c = ref.coal;
    auto margin = [](int64_t m) { return (long long)(m == INT64_MAX ? -1 : m); };
    std::printf("FIGURE coalescing model: %llu CQEs, %llu messages (%llu timer, %llu unjudged, %llu "
                "after a reset), most states %llu (%llu covered by another and dropped), late by the stamp limit "
                "%llu\n",
                (unsigned long long)c.cqes, (unsigned long long)c.messages, (unsigned long long)c.timer_messages,
                (unsigned long long)c.loose_messages, (unsigned long long)c.optional_messages,
                (unsigned long long)c.most_states, (unsigned long long)c.covered_states,
                (unsigned long long)c.stamp_grants);
    std::printf("FIGURE coalescing under masks: %llu mask events, %llu unmasks, %llu late messages, %llu releases, "
                "%llu PBA reads judged\n",
                (unsigned long long)c.masks, (unsigned long long)c.unmasks, (unsigned long long)c.late_messages,
                (unsigned long long)c.release_messages, (unsigned long long)c.pba_reads);
    std::printf("FIGURE coalescing margins in cycles: at once %lld early and %lld late, timer %lld early and %lld "
                "late, release %lld early and %lld late\n",
                margin(c.least_early[0]), margin(c.least_late[0]), margin(c.least_early[1]), margin(c.least_late[1]),
                margin(c.least_early[2]), margin(c.least_late[2]));
  }

  // Host data bytes written for a command so far
  uint64_t host_bytes_to(const Cmd& c) const {
    auto it = data_bytes_.find(&c);
    return it == data_bytes_.end() ? 0 : it->second;
  }

  static double mean(const std::vector<uint64_t>& v) {
    if (v.empty()) return 0;
    double s = 0;
    for (auto x : v) s += x;
    return s / v.size();
  }
  static uint64_t max_of(const std::vector<uint64_t>& v) {
    return v.empty() ? 0 : *std::max_element(v.begin(), v.end());
  }

 private:
  const VerilatedVar* unit_en_ = nullptr;
  uint64_t last_progress_ = 0, last_progress_cycle_ = 0;
  int design_errors_ = 0;
  uint64_t reset_end_ = 0;
  bool cc_en_ = false, flr_seen_ = false;
  uint64_t busy_base_ = 0;
  std::vector<uint64_t> busy_sum_{0};

  // Port events that may hold a coalesced message back, in cycle order
  std::vector<uint64_t> port_events_;
  // SQE reads of each SQ in AR order, by AR number, and whether their data is in
  std::deque<std::pair<uint64_t, bool>> sqe_reads_[NUM_QUEUES];
  std::map<uint64_t, unsigned> sqe_read_sq_;

  static uint64_t between(const std::vector<uint64_t>& events, uint64_t from, uint64_t to) {
    if (to <= from) return 0;
    return std::lower_bound(events.begin(), events.end(), to) - std::lower_bound(events.begin(), events.end(), from);
  }
  void sq_event() {
    port_events_.push_back(now);
  }
  // A fetch-done comes after the last beat of its read and in AR order
  // within the SQ, so one that completes early waits for the older ones
  void sqe_read_done(uint64_t ar) {
    auto found = sqe_read_sq_.find(ar);
    if (found == sqe_read_sq_.end()) return;
    auto& reads = sqe_reads_[found->second];
    sqe_read_sq_.erase(found);
    auto it = std::find_if(reads.begin(), reads.end(), [ar](const auto& r) { return r.first == ar; });
    if (it != reads.end()) it->second = true;
    while (!reads.empty() && reads.front().second) {
      reads.pop_front();
      sq_event();
    }
  }
  std::set<std::string> reset_outputs_seen_;
  bool stale_reported_ = false;
  std::set<uint64_t> used_pages_;
  std::map<uint64_t, CmdP> page_owner_;
  std::map<unsigned, CmdP> tag_cmd_;
  std::map<unsigned, CmdP> cancelled_;  // cancel-ones taken, by tag
  std::map<unsigned, uint64_t> rsp_cycle_;
  std::map<const Cmd*, uint64_t> data_bytes_;
  unsigned abort_free_ = 0xf;
};

}  // namespace tb
