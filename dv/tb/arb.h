// Arbitration helpers shared by the weighted round robin tests
#pragma once

#include "tests.h"

namespace tb {

enum Prio { URGENT, HIGH, MEDIUM, LOW };

// SQE reads as seen on the host AR channel
struct SqeRead {
  uint64_t cycle;
  unsigned sq, entries;
};

inline std::shared_ptr<std::vector<SqeRead>> watch_sqe_reads(Env& env) {
  auto reads = std::make_shared<std::vector<SqeRead>>();
  env.on_sqe_read = [reads](unsigned q, unsigned n, uint64_t t) { reads->push_back({t, q, n}); };
  return reads;
}

inline uint32_t arb_value(unsigned ab, unsigned lpw, unsigned mpw, unsigned hpw) {
  return ab | lpw << 8 | mpw << 16 | hpw << 24;
}

// SQs 1 to n with the given classes, under CC.AMS = 1. Each SQ gets a CQ of
// its own, or with shared_cq set they all post to CQ 1 of that size.
inline Task<bool> wrr_queues(Env& env, const std::vector<unsigned>& prio, unsigned size, uint32_t arb,
                             unsigned ams = 1, unsigned shared_cq = 0) {
  co_await env.fw_init();
  co_await env.apb.write(F_ARB, arb);
  if (!co_await env.enable(32, ams)) co_return false;
  if (shared_cq) {
    co_await env.setup_msix(1);
    if (!co_await env.create_cq(1, shared_cq, 1)) co_return false;
  }
  for (unsigned q = 1; q <= prio.size(); q++) {
    bool created;
    if (shared_cq) {
      created = co_await env.create_sq(q, size, 1, prio[q - 1]);
    } else {
      co_await env.setup_msix(q);
      created = co_await env.create_pair(q, size, q, prio[q - 1]);
    }
    if (!created) co_return false;
    uint32_t cfg = co_await env.apb.read(f_sq(q, QF_CFG));
    TB_CHECK(((cfg >> 8) & 3) == prio[q - 1], "SQ %u CFG %08x, priority class %u expected", q, cfg, prio[q - 1]);
  }
  co_return true;
}

// Fills SQs with one-block reads while their doorbells are held
inline void load(Env& env, unsigned first, unsigned last, unsigned per_sq, uint64_t& lba) {
  for (unsigned q = first; q <= last; q++) {
    env.sq[q].hold_doorbell = true;
    for (unsigned i = 0; i < per_sq; i++, lba += 8) env.submit(q, env.make_rw(false, 1, lba, 0));
  }
}

inline void ring(Env& env, unsigned first, unsigned last) {
  for (unsigned q = first; q <= last; q++) {
    env.sq[q].hold_doorbell = false;
    env.ring_sq(q);
  }
}

// Flushes placed on an SQ whose doorbell is held
inline void load_flushes(Env& env, unsigned q, unsigned count) {
  env.sq[q].hold_doorbell = true;
  for (unsigned i = 0; i < count; i++) env.submit(q, env.make_flush(1));
}

// Rings the SQs in the order given, each after the B response of the one
// before, and returns the cycle of the last B response
inline Task<uint64_t> ring_in_order(Env& env, std::vector<unsigned> sqs) {
  uint64_t last = 0;
  for (unsigned q : sqs) {
    env.sq[q].hold_doorbell = false;
    auto op = env.bar.post(0x1000 + 8 * q, env.sq[q].tail);
    co_await until([op = op.get()] { return op->done; });
    last = op->finished;
  }
  co_return last;
}

// A doorbell counts from 20 cycles after its B response, the bound from a
// doorbell to its SQE read. A read on AR within that time may come from a
// fetch chosen before the doorbell took effect, and is excused.
constexpr uint64_t DOORBELL_EFFECT = 20;

// SQ tail and CQ head doorbells by the cycle of their B response
struct DoorbellLog {
  std::vector<std::vector<std::pair<uint64_t, uint64_t>>> rung;  // SQ: entries rung so far
  std::vector<std::vector<std::pair<uint64_t, unsigned>>> head;  // CQ: head written
  std::vector<unsigned> tail;
  std::vector<uint64_t> total;

  template <typename T>
  static T value_by(const std::vector<std::pair<uint64_t, T>>& log, uint64_t cycle, T initial) {
    auto after = std::upper_bound(log.begin(), log.end(), cycle, [](uint64_t c, const auto& e) { return c < e.first; });
    return after == log.begin() ? initial : std::prev(after)->second;
  }
  // Entries of SQ q rung by doorbells that had taken effect at cycle
  uint64_t rung_by(unsigned q, uint64_t cycle) const {
    return cycle < DOORBELL_EFFECT ? 0 : value_by<uint64_t>(rung[q], cycle - DOORBELL_EFFECT, 0);
  }
  uint64_t rung_any(unsigned q, uint64_t cycle) const { return value_by<uint64_t>(rung[q], cycle, 0); }
  unsigned head_by(unsigned c, uint64_t cycle) const {
    return value_by<unsigned>(head[c], cycle < DOORBELL_EFFECT ? 0 : cycle - DOORBELL_EFFECT, head[c][0].second);
  }
};

inline std::shared_ptr<DoorbellLog> log_doorbells(Env& env, unsigned queues) {
  auto log = std::make_shared<DoorbellLog>();
  log->rung.resize(queues);
  log->head.resize(queues);
  log->total.assign(queues, 0);
  for (unsigned q = 0; q < queues; q++) {
    log->tail.push_back(env.sq[q].tail);
    log->head[q].push_back({0, env.cq[q].head_seen});
  }
  auto previous = env.bar.on_write_b;
  env.bar.on_write_b = [&env, previous, log](const RegOp& op) {
    if (previous) previous(op);
    if (op.addr < 0x1000 || op.addr >= 0x1000 + 8 * log->tail.size()) return;
    unsigned q = (op.addr - 0x1000) / 8, value = op.data & 0xffff;
    if (op.addr & 4) {
      log->head[q].push_back({op.b_valid, value});
    } else if (env.sq[q].size) {
      log->total[q] += Env::dist(log->tail[q], value, env.sq[q].size);
      log->tail[q] = value;
      log->rung[q].push_back({op.b_valid, log->total[q]});
    }
  };
  return log;
}

inline unsigned io_out(const Env& env, unsigned sqs) {
  unsigned n = 0;
  for (unsigned q = 1; q <= sqs; q++) n += env.sq[q].out.size();
  return n;
}

// The host's commands bound to CQ c plus the CQ entries not yet released by
// a head doorbell that has taken effect. While this stays below the CQ size
// the CQ always has room and never parks, so that exception to strict
// priority cannot apply.
inline unsigned cq_claimed(const Env& env, const DoorbellLog& log, unsigned c, unsigned sqs) {
  unsigned claimed = 0;
  for (unsigned q = 0; q <= sqs; q++)
    if (env.sq[q].cqid == c) claimed += env.sq[q].out.size();
  const HostCq& h = env.cq[c];
  return claimed + Env::dist(log.head_by(c, env.now), h.ctl_tail, h.size);
}


// Most grants of its group that a backlogged SQ saw go to the others between
// two of its own reads, by group
inline std::vector<unsigned> round_robin_waits(const std::vector<SqeRead>& reads, const DoorbellLog& log,
                                               const std::vector<unsigned>& group, unsigned groups,
                                               const std::vector<unsigned>& members, const char* phase) {
  std::vector<unsigned> waited(group.size()), most(groups);
  std::vector<uint64_t> read(group.size());
  std::vector<bool> backlogged(group.size());
  for (auto& r : reads) {
    unsigned g = group[r.sq];
    for (unsigned q = 0; q < group.size(); q++) waited[q] += q != r.sq && group[q] == g && backlogged[q];
    if (backlogged[r.sq]) {
      most[g] = std::max(most[g], waited[r.sq]);
      TB_CHECK(waited[r.sq] <= members[g], "%s: SQ %u read @%llu after %u reads of the other %u SQs of its %s",
               phase, r.sq, (unsigned long long)r.cycle, waited[r.sq], members[g] - 1,
               members[g] == group.size() ? "round robin" : "class");
    }
    read[r.sq] += r.entries;
    waited[r.sq] = 0;
    backlogged[r.sq] = log.rung_by(r.sq, r.cycle) > read[r.sq];
  }
  return most;
}

}  // namespace tb
