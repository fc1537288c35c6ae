#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../common/bench_args.h"
#include "Vkt_pipe_tb.h"
#include "pipe_model.h"
#include "verilated.h"

#ifndef PIPE_SETS
#define PIPE_SETS 2048
#endif
#ifndef PIPE_WAYS
#define PIPE_WAYS 4
#endif

using namespace pipe_model;

namespace {

// Numbers of the specification
constexpr uint64_t kWritebackCycle = 16;  // issue to writeback, export and tree input
constexpr uint64_t kLookupCycle = 2;      // credit of an op that will not export comes back
constexpr unsigned kVrdDepth = 16;
constexpr unsigned kExpDepth = 8;
constexpr unsigned kForceScan = 63;
constexpr unsigned kMetaDepth = 8;
constexpr unsigned kPairs = PIPE_SETS * PIPE_WAYS;
constexpr unsigned kKindPacket = 1;
constexpr unsigned kKindAge = 2;
constexpr unsigned kKindFlush = 3;
constexpr unsigned kMaxErrors = 10;

struct Flow {
  uint32_t set;
  uint32_t tag;
};

struct Pending {
  uint64_t cycle;
  OpResult result;
};

// One issued op with what the model expects of it
struct Issue {
  uint64_t cycle;
  unsigned kind;
  uint32_t set;
  uint32_t way;  // visited way of a scanner op
  uint32_t tag;  // packet only
  OpResult result;
};

// Stimulus settings of one scenario
struct Scenario {
  std::string name;
  uint64_t packets = 10000;
  double rate = 1.0;  // packets offered per cycle, a third fills every slot
  double credit_rate = 1.0;  // chance per cycle that one record leaves each output FIFO
  double stall_chance = 0.0;  // chance per cycle that the outputs stop for a while
  unsigned stall_max = 0;
  unsigned time_step_max = 2;
  double time_jump_chance = 0.0;
  double not_keyed_chance = 0.02;
  uint32_t age_interval = 0;
  uint32_t age_timeout = 0xFFFFFFFF;
  std::function<Flow(uint64_t)> flow;  // flow of packet n
  std::function<void(uint64_t)> hook;  // per-cycle directed actions
  std::function<bool()> running;  // directed sequence not finished yet
  std::vector<std::pair<const char*, const uint64_t Cover::*>> needs;
  bool needs_forced = false;
  bool needs_credit_block = false;
  bool needs_flush_done = false;
};

class Bench {
 public:
  Bench(uint64_t seed) : model_(PIPE_SETS, PIPE_WAYS), rng_(seed) {
    dut_ = std::make_unique<Vkt_pipe_tb>();
  }

  ~Bench() { dut_->final(); }

  bool run(Scenario& scenario);
  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));

  // Directed helpers for hooks
  void push(const Flow& flow) { offer(flow); }
  void freeze_time(bool frozen) { time_frozen_ = frozen; }
  bool request_flush() {
    if (flush_busy_exp_ || flush_request_) return false;
    flush_request_ = true;
    return true;
  }
  void request_reset() { reset_request_ = true; }
  bool fifo_empty() const { return fifo_.empty(); }
  bool pipe_quiet() const { return retire_.empty() && fifo_.empty(); }
  bool flush_busy() const { return flush_busy_exp_; }
  bool ready() const { return init_seen_; }
  bool slot_next() const { return init_seen_ && last_phase_ == 2; }  // next cycle can issue
  void advance_time(uint32_t step) { now_ += step; }
  void kick_aging() { age_kick_ = true; }
  const std::vector<Issue>& issues() const { return issues_; }
  uint64_t issued() const { return issued_packets_; }
  uint32_t random(uint32_t bound) { return static_cast<uint32_t>(rng_() % bound); }

 private:
  void reset_all(unsigned cycles);
  void step();
  void drive();
  void observe();
  void after_edge();
  void offer(const Flow& flow);
  void check_tree(const TreeRecord* exp);
  void check_export(const ExportRecord* exp);
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  std::unique_ptr<Vkt_pipe_tb> dut_;
  Model model_;
  std::mt19937_64 rng_;
  Scenario* scenario_ = nullptr;
  unsigned errors_ = 0;

  // Time and stimulus
  uint64_t cycle_ = 0;
  uint32_t now_ = 0;
  bool time_frozen_ = false;
  std::deque<Packet> fifo_;
  uint16_t seq_ = 0;
  uint64_t offered_ = 0;
  bool flush_request_ = false;
  bool flush_pulse_ = false;
  bool reset_request_ = false;
  bool age_kick_ = false;
  bool in_reset_ = false;
  unsigned stall_ = 0;
  bool vrd_credit_ = false;
  bool exp_credit_ = false;
  bool pop_seen_ = false;
  bool scan_seen_ = false;

  // Expected state
  std::deque<Pending> retire_;
  std::deque<uint64_t> exp_return_;
  unsigned vrd_reserved_ = 0;
  unsigned exp_reserved_ = 0;
  unsigned vrd_held_ = 0;  // records in the output FIFOs
  unsigned exp_held_ = 0;
  unsigned run_ = 0;
  int occupancy_exp_ = 0;
  bool init_seen_ = false;
  uint64_t reset_release_ = 0;
  int last_phase_ = -1;
  uint64_t last_issue_ = 0;
  bool any_issue_ = false;
  bool flush_busy_exp_ = false;
  bool flush_active_exp_ = false;
  bool flush_start_ = false;
  uint32_t flush_pair_ = 0;
  uint64_t flush_clear_ = 0;
  uint64_t flush_begin_ = 0;
  uint32_t age_pair_ = 0;
  uint64_t issued_packets_ = 0;
  uint64_t aging_ops_ = 0;
  uint64_t aging_cycles_ = 0;
  uint64_t last_age_issue_ = 0;
  uint64_t forced_ = 0;
  uint64_t credit_blocks_ = 0;
  uint64_t flushes_done_ = 0;
  uint64_t longest_flush_ = 0;
  std::vector<Issue> issues_;
};

void Bench::error(const char* fmt, ...) {
  errors_++;
  if (errors_ > kMaxErrors) return;
  va_list args;
  va_start(args, fmt);
  std::fprintf(stderr, "ERROR %s cycle %" PRIu64 ": ", scenario_ ? scenario_->name.c_str() : "-",
               cycle_);
  std::vfprintf(stderr, fmt, args);
  std::fprintf(stderr, "\n");
  va_end(args);
}

// ---------------------------------------------------------------------------
// STIMULUS
// ---------------------------------------------------------------------------
void Bench::offer(const Flow& flow) {
  Packet pkt;
  pkt.seq = seq_++;
  pkt.port = static_cast<uint8_t>(random(4));
  pkt.keyed = !chance(scenario_->not_keyed_chance);
  pkt.parse_err = !pkt.keyed && chance(0.5);
  pkt.no_l4 = chance(0.1);
  pkt.set = flow.set;
  pkt.tag = flow.tag & 0xFFFFFF;
  static const uint8_t protos[] = {6, 17, 1, 47};
  pkt.proto = protos[random(4)];
  pkt.sport = static_cast<uint16_t>(random(65536));
  pkt.dport = static_cast<uint16_t>(random(65536));
  pkt.len = chance(0.01) ? 0xFFFF : static_cast<uint16_t>(40 + random(1461));
  pkt.arrival = now_;
  pkt.pay_bytes = static_cast<uint8_t>(random(33));
  pkt.pay_word = static_cast<uint16_t>(random(65536));
  pkt.ent_thr = static_cast<uint16_t>(random(65536));
  pkt.wexp = static_cast<uint8_t>(8 + random(5));
  pkt.bank = chance(0.5);
  pkt.bank_valid = chance(0.8);
  fifo_.push_back(pkt);
  offered_++;
}

void Bench::drive() {
  Vkt_pipe_tb& d = *dut_;
  d.clk_i = 0;
  d.rst_ni = in_reset_ ? 0 : 1;
  d.now_i = now_;
  d.age_timeout_i = scenario_->age_timeout;
  // A kick is one cycle at interval 1, which expires a count that is already
  // one or more, so the request is pending from the next cycle
  d.age_interval_i = age_kick_ ? 1 : scenario_->age_interval;
  age_kick_ = false;

  flush_pulse_ = false;
  if (flush_request_ && !in_reset_) {
    flush_pulse_ = true;
    flush_request_ = false;
  }
  d.flush_i = flush_pulse_;

  d.meta_valid_i = !fifo_.empty();
  const Packet head = fifo_.empty() ? Packet{} : fifo_.front();
  d.meta_seq_i = head.seq;
  d.meta_port_i = head.port;
  d.meta_keyed_i = head.keyed;
  d.meta_no_l4_i = head.no_l4;
  d.meta_parse_err_i = head.parse_err;
  d.meta_set_i = head.set;
  d.meta_tag_i = head.tag;
  d.meta_proto_i = head.proto;
  d.meta_sport_i = head.sport;
  d.meta_dport_i = head.dport;
  d.meta_len_i = head.len;
  d.meta_arrival_i = head.arrival;
  d.meta_pay_word_i = head.pay_word;
  d.meta_pay_bytes_i = head.pay_bytes;
  d.meta_ent_thr_i = head.ent_thr;
  d.meta_wexp_i = head.wexp;
  d.meta_bank_i = head.bank;
  d.meta_bank_valid_i = head.bank_valid;

  // Records leave the output FIFOs at random, with occasional long stalls
  if (stall_ > 0) {
    stall_--;
  } else if (scenario_->stall_chance > 0 && chance(scenario_->stall_chance)) {
    stall_ = 1 + random(scenario_->stall_max);
  }
  vrd_credit_ = !in_reset_ && stall_ == 0 && vrd_held_ > 0 && chance(scenario_->credit_rate);
  exp_credit_ = !in_reset_ && stall_ == 0 && exp_held_ > 0 && chance(scenario_->credit_rate);
  d.vrd_credit_i = vrd_credit_;
  d.exp_credit_i = exp_credit_;
}

// ---------------------------------------------------------------------------
// CHECKS
// ---------------------------------------------------------------------------
void Bench::check_tree(const TreeRecord* exp) {
  Vkt_pipe_tb& d = *dut_;
  if (!d.tree_valid_o) {
    if (exp) error("verdict input missing for seq %u", exp->seq);
    return;
  }
  if (!exp) {
    error("unexpected verdict input seq %u", static_cast<unsigned>(d.tree_seq_o));
    return;
  }
  for (unsigned f = 0; f < kFeatures; f++) {
    const uint16_t got = static_cast<uint16_t>(d.tree_feat_o[f / 2] >> (16 * (f % 2)));
    if (got != exp->feat[f]) {
      error("seq %u feature %u is %04x, expected %04x", exp->seq, f, got, exp->feat[f]);
    }
  }
  if (d.tree_flow_o != exp->flow) {
    error("seq %u flow %x, expected %x", exp->seq, static_cast<unsigned>(d.tree_flow_o), exp->flow);
  }
  if (d.tree_seq_o != exp->seq) {
    error("seq %u out of order, expected %u", static_cast<unsigned>(d.tree_seq_o), exp->seq);
  }
  if (d.tree_entropy_o != exp->entropy) error("seq %u entropy", exp->seq);
  if (d.tree_flags_o != exp->flags) {
    error("seq %u flags %03x, expected %03x", exp->seq, static_cast<unsigned>(d.tree_flags_o),
          exp->flags);
  }
  if (d.tree_bank_o != exp->bank || d.tree_bank_valid_o != exp->bank_valid) {
    error("seq %u bank", exp->seq);
  }
  if (d.tree_other_o) error("seq %u class, action or reserved bits set", exp->seq);
}

void Bench::check_export(const ExportRecord* exp) {
  Vkt_pipe_tb& d = *dut_;
  if (!d.exp_push_o) {
    if (exp) error("export missing for flow %x tag %06x", exp->flow, exp->tag);
    return;
  }
  if (!exp) {
    error("unexpected export flow %x reason %u", static_cast<unsigned>(d.exp_flow_o),
          static_cast<unsigned>(d.exp_reason_o));
    return;
  }
  const bool stats_ok = d.exp_len_mean_o == exp->stats.len_mean &&
                        d.exp_len_var_o == exp->stats.len_var &&
                        d.exp_iat_mean_o == exp->stats.iat_mean &&
                        d.exp_iat_var_o == exp->stats.iat_var;
  if (d.exp_reason_o != exp->reason || d.exp_flow_o != exp->flow || d.exp_tag_o != exp->tag ||
      d.exp_count_o != exp->count || d.exp_last_o != exp->last || !stats_ok ||
      d.exp_op_time_o != exp->op_time || d.exp_next_seq_o != exp->next_seq || d.exp_rsvd_o) {
    error("export differs: got reason %u flow %x tag %06x count %u last %u op_time %u next_seq %u"
          " stats %" PRIx64 "/%x/%" PRIx64 "/%x; expected reason %u flow %x tag %06x count %u"
          " last %u op_time %u next_seq %u stats %" PRIx64 "/%x/%" PRIx64 "/%x",
          static_cast<unsigned>(d.exp_reason_o), static_cast<unsigned>(d.exp_flow_o),
          static_cast<unsigned>(d.exp_tag_o), static_cast<unsigned>(d.exp_count_o),
          static_cast<unsigned>(d.exp_last_o), static_cast<unsigned>(d.exp_op_time_o),
          static_cast<unsigned>(d.exp_next_seq_o), static_cast<uint64_t>(d.exp_len_mean_o),
          static_cast<unsigned>(d.exp_len_var_o), static_cast<uint64_t>(d.exp_iat_mean_o),
          static_cast<unsigned>(d.exp_iat_var_o), exp->reason, exp->flow, exp->tag, exp->count,
          exp->last, exp->op_time, exp->next_seq, exp->stats.len_mean, exp->stats.len_var,
          exp->stats.iat_mean, exp->stats.iat_var);
  }
}

void Bench::observe() {
  Vkt_pipe_tb& d = *dut_;
  const unsigned phase = d.phase_o;
  const bool pop = d.meta_pop_o;
  const bool scan = d.scan_issue_o;
  pop_seen_ = pop;
  scan_seen_ = scan;

  // Slot grid
  if (last_phase_ >= 0 && phase != static_cast<unsigned>((last_phase_ + 1) % 3)) {
    error("slot phase went from %d to %u", last_phase_, phase);
  }
  last_phase_ = static_cast<int>(phase);
  if ((pop || scan) && phase != 0) error("op issued in phase %u", phase);
  if (pop && scan) error("packet and scanner op in one slot");

  // Reset sweep
  if (!init_seen_) {
    if (pop || scan) error("op issued during the reset sweep");
    if (d.init_done_o) {
      init_seen_ = true;
      if (cycle_ - reset_release_ < PIPE_SETS) {
        error("sweep ended after %" PRIu64 " cycles", cycle_ - reset_release_);
      }
    } else if (cycle_ - reset_release_ > PIPE_SETS + 2) {
      error("sweep not done after %" PRIu64 " cycles", cycle_ - reset_release_);
      init_seen_ = true;
    }
  }

  // Issue rule
  if (init_seen_ && phase == 0) {
    const bool credits = vrd_reserved_ < kVrdDepth && exp_reserved_ < kExpDepth;
    const bool ready = !fifo_.empty() && credits;
    if (pop && !ready) error("packet issued without credit");
    if (!pop && ready) {
      if (scan && run_ == kForceScan) {
        forced_++;
      } else {
        error("ready packet not issued (run %u, scanner %d)", run_, scan);
      }
    }
    if (pop && run_ == kForceScan && flush_active_exp_) error("scanner slot not forced");
    if (scan && exp_reserved_ >= kExpDepth) error("scanner op issued without export credit");
    if (!fifo_.empty() && !credits) credit_blocks_++;
    // Packet slots since the last scanner op; an empty slot keeps the count
    run_ = scan ? 0 : (pop ? std::min(run_ + 1, kForceScan) : run_);
  }

  const int64_t slot = static_cast<int64_t>(cycle_ / 3);
  if (pop) {
    if (fifo_.empty()) {
      error("pop from an empty FIFO");
    } else {
      const Packet pkt = fifo_.front();
      fifo_.pop_front();
      OpResult result = model_.packet(pkt, slot);
      if (!result.has_export) exp_return_.push_back(cycle_ + kLookupCycle);
      retire_.push_back({cycle_ + kWritebackCycle, result});
      if (scenario_->running) {
        issues_.push_back({cycle_, kKindPacket, pkt.set, 0, pkt.tag, result});
      }
      issued_packets_++;
    }
  }

  if (scan) {
    const unsigned kind = d.scan_kind_o;
    const bool flush = flush_active_exp_;
    const uint32_t pair = flush ? flush_pair_ : age_pair_;
    const unsigned set = pair / PIPE_WAYS;
    const unsigned way = pair % PIPE_WAYS;
    if (kind != (flush ? kKindFlush : kKindAge)) error("scanner op kind %u", kind);
    if (!flush && flush_busy_exp_) error("aging op during a flush");
    if (!flush && scenario_->age_interval == 0) error("aging op with aging disabled");
    if (d.scan_set_o != set || d.scan_way_o != way) {
      error("scanner visits set %u way %u, walk is at set %u way %u",
            static_cast<unsigned>(d.scan_set_o), static_cast<unsigned>(d.scan_way_o), set, way);
    }
    OpResult result = model_.scan(flush, set, way, now_, scenario_->age_timeout, slot);
    if (!result.has_export) exp_return_.push_back(cycle_ + kLookupCycle);
    retire_.push_back({cycle_ + kWritebackCycle, result});
    if (scenario_->running) issues_.push_back({cycle_, kind, set, way, 0, result});
    if (flush) {
      if (++flush_pair_ == kPairs) {
        flush_active_exp_ = false;
        flush_clear_ = cycle_ + kWritebackCycle + 1;
      }
    } else {
      age_pair_ = (age_pair_ + 1) % kPairs;
      aging_ops_++;
      // A pending request waits at most for 63 packet slots and one export credit
      if (last_age_issue_ != 0 && scenario_->stall_chance == 0 &&
          cycle_ - last_age_issue_ > scenario_->age_interval + 3 * (kForceScan + 2) &&
          scenario_->credit_rate >= 1.0) {
        error("aging op %" PRIu64 " cycles after the previous one", cycle_ - last_age_issue_);
      }
      last_age_issue_ = cycle_;
    }
  }

  if (pop || scan) {
    last_issue_ = cycle_;
    any_issue_ = true;
  }

  // Writeback outputs
  const OpResult* exp = nullptr;
  if (!retire_.empty() && retire_.front().cycle == cycle_) exp = &retire_.front().result;
  if (!retire_.empty() && retire_.front().cycle < cycle_) {
    error("lost writeback of an op");
    retire_.pop_front();
  }
  check_tree(exp && exp->has_tree ? &exp->tree : nullptr);
  check_export(exp && exp->has_export ? &exp->exp : nullptr);
  const unsigned events = d.evt_o;
  if (events != (exp ? exp->events : 0u)) {
    error("events %02x, expected %02x", events, exp ? exp->events : 0u);
  }

  if (static_cast<int>(d.occupancy_o) != occupancy_exp_) {
    error("occupancy %u, expected %d", static_cast<unsigned>(d.occupancy_o), occupancy_exp_);
  }
  if (exp) {
    occupancy_exp_ += exp->occupancy_delta;
    retire_.pop_front();
  }

  if (d.tree_valid_o && ++vrd_held_ > kVrdDepth) error("verdict FIFO overflow");
  if (d.exp_push_o && ++exp_held_ > kExpDepth) error("export FIFO overflow");

  // Flush status
  if (d.flush_busy_o != flush_busy_exp_) {
    error("flush busy %d, expected %d", d.flush_busy_o, flush_busy_exp_);
  }
  if (flush_pulse_ && !flush_busy_exp_) flush_start_ = true;

  // Idle: nothing between issue and writeback, and quiet a while after
  const bool recent = any_issue_ && cycle_ - last_issue_ <= kWritebackCycle;
  if (d.idle_o && recent) error("idle with an op in flight");
  if (!d.idle_o && init_seen_ && !(any_issue_ && cycle_ - last_issue_ <= kWritebackCycle + 4)) {
    error("not idle long after the last op");
  }

  if (scenario_->age_interval != 0 && !flush_busy_exp_) aging_cycles_++;
}

void Bench::after_edge() {
  if (vrd_credit_) vrd_held_--;
  if (exp_credit_) exp_held_--;
  if (pop_seen_) vrd_reserved_++;
  if (pop_seen_ || scan_seen_) exp_reserved_++;
  if (vrd_credit_) vrd_reserved_--;
  if (exp_credit_) exp_reserved_--;
  while (!exp_return_.empty() && exp_return_.front() == cycle_) {
    exp_reserved_--;
    exp_return_.pop_front();
  }

  if (flush_start_) {
    flush_start_ = false;
    flush_busy_exp_ = true;
    flush_active_exp_ = true;
    flush_pair_ = 0;
    flush_begin_ = cycle_ + 1;
    last_age_issue_ = 0;
  }
  if (flush_busy_exp_ && !flush_active_exp_ && cycle_ + 1 == flush_clear_) {
    flush_busy_exp_ = false;
    flushes_done_++;
    const uint64_t length = flush_clear_ - flush_begin_;
    longest_flush_ = std::max(longest_flush_, length);
    // Every pair within one forced slot per 64, when the outputs drain freely
    const uint64_t bound = uint64_t{3} * (kForceScan + 1) * kPairs + kWritebackCycle + 4;
    if (scenario_->credit_rate >= 1.0 && scenario_->stall_chance == 0 && length > bound) {
      error("flush took %" PRIu64 " cycles, bound %" PRIu64, length, bound);
    }
  }
}

void Bench::step() {
  drive();
  dut_->eval();
  if (!in_reset_) observe();
  dut_->clk_i = 1;
  dut_->eval();
  if (!in_reset_) after_edge();
  cycle_++;
  if (!time_frozen_) {
    now_ += random(scenario_->time_step_max + 1);
    if (scenario_->time_jump_chance > 0 && chance(scenario_->time_jump_chance)) now_ += 70000;
  }
}

void Bench::reset_all(unsigned cycles) {
  in_reset_ = true;
  dut_->rst_ni = 1;
  dut_->clk_i = 0;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
  for (unsigned i = 0; i < cycles; i++) step();
  in_reset_ = false;

  model_.reset();
  offered_ -= fifo_.size();
  fifo_.clear();
  retire_.clear();
  exp_return_.clear();
  seq_ = 0;
  vrd_reserved_ = exp_reserved_ = 0;
  vrd_held_ = exp_held_ = 0;
  run_ = 0;
  occupancy_exp_ = 0;
  init_seen_ = false;
  reset_release_ = cycle_;
  last_phase_ = -1;
  any_issue_ = false;
  flush_busy_exp_ = flush_active_exp_ = flush_start_ = false;
  flush_request_ = false;
  flush_pair_ = 0;
  age_pair_ = 0;
  stall_ = 0;
  last_age_issue_ = 0;
}

// ---------------------------------------------------------------------------
// SCENARIO RUN
// ---------------------------------------------------------------------------
bool Bench::run(Scenario& scenario) {
  scenario_ = &scenario;
  errors_ = 0;
  model_.clear_cover();
  forced_ = credit_blocks_ = flushes_done_ = longest_flush_ = 0;
  issued_packets_ = offered_ = aging_ops_ = aging_cycles_ = 0;
  time_frozen_ = false;
  age_kick_ = false;
  issues_.clear();
  reset_all(3 + random(5));

  // Traffic
  const uint64_t limit = scenario.packets * 40 + 4000000;
  uint64_t start = cycle_;
  auto busy = [&scenario, this]() {
    return issued_packets_ < scenario.packets || (scenario.running && scenario.running());
  };
  while (busy() && errors_ == 0 && cycle_ - start < limit) {
    if (reset_request_) {
      // Sometimes a flush request in the first cycle after the reset
      reset_request_ = false;
      reset_all(1 + random(4));
      if (random(2) == 0) request_flush();
      continue;
    }
    if (offered_ < scenario.packets && fifo_.size() < kMetaDepth && chance(scenario.rate)) {
      offer(scenario.flow(offered_));
    }
    if (scenario.hook) scenario.hook(cycle_);
    step();
  }
  if (busy() && errors_ == 0) error("traffic did not drain");

  // Drain, then flush what is left and compare it with the model
  scenario.hook = nullptr;
  const uint32_t age_interval = scenario.age_interval;
  scenario.age_interval = 0;
  for (unsigned i = 0; i < 40 && errors_ == 0; i++) step();
  while (flush_busy_exp_ && errors_ == 0 && cycle_ - start < limit) step();
  request_flush();
  for (unsigned i = 0; i < 4; i++) step();
  // Backpressure stays on, so the walk can wait for export credits
  const uint64_t flush_limit = cycle_ + 3 * (kForceScan + 1) * kPairs + 200000;
  while (flush_busy_exp_ && errors_ == 0 && cycle_ < flush_limit) step();
  for (unsigned i = 0; i < 40; i++) step();
  if (flush_busy_exp_) error("final flush did not finish");
  if (model_.occupancy() != 0) error("model holds %u flows after the flush", model_.occupancy());
  if (dut_->occupancy_o != 0) error("occupancy %u after the flush", (unsigned)dut_->occupancy_o);
  if (!retire_.empty()) error("%zu ops never wrote back", retire_.size());
  if (!dut_->idle_o) error("not idle after the drain");

  // All credits must come back
  scenario.credit_rate = 1.0;
  scenario.stall_chance = 0.0;
  stall_ = 0;
  for (unsigned i = 0; i < 40; i++) step();
  if (vrd_reserved_ != 0 || exp_reserved_ != 0) {
    error("credits not returned: verdict %u export %u", vrd_reserved_, exp_reserved_);
  }

  // Cover points
  const Cover& cover = model_.cover();
  for (const auto& need : scenario.needs) {
    if (cover.*(need.second) == 0) error("cover point %s not reached", need.first);
  }
  if (scenario.needs_forced && forced_ == 0) error("no forced scanner slot");
  if (scenario.needs_credit_block && credit_blocks_ == 0) error("credits never ran out");
  if (scenario.needs_flush_done && flushes_done_ < 2) error("flush under traffic did not finish");
  if (age_interval != 0 && aging_cycles_ > 0 &&
      aging_ops_ > aging_cycles_ / age_interval + 4 + flushes_done_) {
    error("%" PRIu64 " aging ops in %" PRIu64 " cycles at interval %u", aging_ops_, aging_cycles_,
          age_interval);
  }
  scenario.age_interval = age_interval;

  std::printf("%-22s %s  packets %" PRIu64 " cycles %" PRIu64
              " hits %" PRIu64 " in-flight %" PRIu64 " next-slot %" PRIu64
              " insert-hit %" PRIu64 " misses %" PRIu64 " evict %" PRIu64 "/%" PRIu64 "/%" PRIu64
              " scan-evict %" PRIu64 "/%" PRIu64 "/%" PRIu64 " aged %" PRIu64 " flushed %" PRIu64
              " ties %" PRIu64 " sat %" PRIu64 " exp %" PRIu64 " iat-sat %" PRIu64
              " forced %" PRIu64 " blocked %" PRIu64 " flushes %" PRIu64 " (longest %" PRIu64
              ")\n",
              scenario.name.c_str(), errors_ ? "FAIL" : "pass", issued_packets_, cycle_ - start,
              cover.hits, cover.hit_in_flight, cover.hit_next_slot, cover.insert_then_hit,
              cover.misses, cover.miss_evict, cover.miss_evict_in_flight,
              cover.miss_evict_next_slot, cover.scan_evict, cover.scan_evict_in_flight,
              cover.scan_evict_next_slot, cover.aged, cover.flushed, cover.victim_tie,
              cover.count_saturated, cover.exp_phase, cover.iat_saturated, forced_,
              credit_blocks_, flushes_done_, longest_flush_);
  std::fflush(stdout);
  return errors_ == 0;
}

// ---------------------------------------------------------------------------
// SLOT RACES
// ---------------------------------------------------------------------------
// Flow A lives in set 0 way 0, the first pair of both scanner walks, and a
// second op on it issues exactly gap slots after the first. Time stands still
// except for the steps taken here.
enum class Second { kPacket, kFlush, kAge, kMiss };

struct Race {
  const char* name;
  unsigned gap;
  bool update;  // the first op hits an A inserted earlier
  Second second;
};

struct RaceState {
  unsigned stage = 0;
  uint64_t start = 0;
  uint64_t first = 0;
  Flow flow{0, 0};
};

constexpr unsigned kRaceDone = 5;
constexpr uint64_t kRaceTimeout = 100000;
constexpr uint32_t kFillerTag = 0x300000;
constexpr uint32_t kIntruderTag = 0x3FFFFF;

// The model must see the intended case, or the race proves nothing
void check_race(Bench& bench, const Race& race, const RaceState& state) {
  const std::vector<Issue>& log = bench.issues();
  size_t i = 0;
  while (i < log.size() && log[i].cycle != state.first) i++;
  if (i == log.size() || log[i].kind != kKindPacket || log[i].tag != state.flow.tag) {
    bench.error("first op of the race did not issue at cycle %" PRIu64, state.first);
    return;
  }
  if (i + 1 == log.size()) {
    bench.error("second op of the race never issued");
    return;
  }
  const Issue& first = log[i];
  const Issue& second = log[i + 1];
  const uint64_t spacing = second.cycle - first.cycle;
  if (spacing != 3 * race.gap) {
    bench.error("second op issued %" PRIu64 " cycles after the first, not %u", spacing,
                3 * race.gap);
  }

  const unsigned first_events = race.update ? kEvtHit : kEvtNewFlow;
  if ((first.result.events & (kEvtHit | kEvtNewFlow)) != first_events ||
      first.result.tree.flow != 0) {
    bench.error("first op has events %02x in flow %x", first.result.events,
                first.result.tree.flow);
  }
  const uint16_t count = race.update ? 2 : 1;

  const OpResult& r = second.result;
  switch (race.second) {
    case Second::kPacket:
      if (second.kind != kKindPacket || second.tag != state.flow.tag || r.events != kEvtHit ||
          r.tree.flow != 0 || r.tree.feat[kFeatCount] != count + 1 ||
          (r.tree.flags & kFlagNewFlow) != 0 || r.occupancy_delta != 0) {
        bench.error("second packet is not a hit on A (events %02x count %u)", r.events,
                    r.tree.feat[kFeatCount]);
      }
      break;
    case Second::kFlush:
    case Second::kAge: {
      const bool flush = race.second == Second::kFlush;
      if (second.kind != (flush ? kKindFlush : kKindAge) || second.set != 0 || second.way != 0 ||
          !r.has_export || r.exp.reason != (flush ? kReasonFlushed : kReasonAged) ||
          r.exp.tag != state.flow.tag || r.exp.count != count) {
        bench.error("scanner op kind %u at set %u way %u does not export A with count %u",
                    second.kind, second.set, second.way, count);
      }
      break;
    }
    case Second::kMiss:
      if (second.kind != kKindPacket || !r.has_export || r.exp.reason != kReasonEvicted ||
          r.exp.flow != 0 || r.exp.tag != state.flow.tag || r.exp.count != count) {
        bench.error("miss does not evict A with count %u", count);
      }
      break;
  }
}

void add_races(std::vector<Scenario>& list, Bench& bench, std::mt19937_64& rng) {
  const Race races[] = {
      {"gap5_packet", 5, false, Second::kPacket},
      {"gap5_flush", 5, false, Second::kFlush},
      {"gap5_age", 5, false, Second::kAge},
      {"gap1_flush_insert", 1, false, Second::kFlush},
      {"gap1_flush_update", 1, true, Second::kFlush},
      {"gap1_age_insert", 1, false, Second::kAge},
      {"gap1_age_update", 1, true, Second::kAge},
      {"gap1_evict_insert", 1, false, Second::kMiss},
      {"gap1_evict_update", 1, true, Second::kMiss},
  };
  for (const Race& race : races) {
    Scenario s;
    s.name = race.name;
    s.packets = 0;
    s.rate = 0.0;
    s.not_keyed_chance = 0.0;
    if (race.second == Second::kAge) {
      // The timer never expires by itself, only the kick issues an aging op
      s.age_interval = 0xFFFFFFFF;
      s.age_timeout = 0;
    }
    s.flow = [](uint64_t) { return Flow{0, 0}; };
    auto state = std::make_shared<RaceState>();
    state->flow = Flow{0, 0x0A0000 + static_cast<uint32_t>(rng() & 0xFFFF)};
    Bench* b = &bench;
    s.hook = [b, race, state](uint64_t cycle) {
      RaceState& st = *state;
      if (st.stage == 0) {
        st.start = cycle;
        st.stage = 1;
      }
      if (st.stage < kRaceDone && cycle - st.start > kRaceTimeout) {
        b->error("race stuck in stage %u", st.stage);
        st.stage = kRaceDone;
        return;
      }
      const uint64_t at = st.first + 3 * race.gap;
      switch (st.stage) {
        case 1:
          // Setup: A itself for an update, and a full set for a victim race
          if (!b->ready() || !b->pipe_quiet() || b->flush_busy()) return;
          b->freeze_time(true);
          if (race.update) b->push(st.flow);
          if (race.second == Second::kMiss) {
            for (unsigned w = race.update ? 1 : 0; w < PIPE_WAYS; w++) {
              b->push({0, kFillerTag + w});
            }
          }
          st.stage = 2;
          break;
        case 2:
          // First op, issued in this cycle. Every way of a victim race keeps
          // the same last time, so the tie goes to way 0.
          if (!b->pipe_quiet() || !b->slot_next()) return;
          if (race.update && race.second != Second::kMiss) b->advance_time(5);
          b->push(st.flow);
          st.first = cycle;
          st.stage = 3;
          break;
        case 3:
          // One time step after the first op, so a zero timeout expires A
          if (cycle == st.first + 1 && race.second != Second::kMiss) b->advance_time(1);
          if (cycle + 1 == at && race.second == Second::kFlush && !b->request_flush()) {
            b->error("flush request refused");
          }
          if (cycle + 1 == at && race.second == Second::kAge) b->kick_aging();
          if (cycle == at && race.second == Second::kPacket) b->push(st.flow);
          if (cycle == at && race.second == Second::kMiss) b->push({0, kIntruderTag});
          if (cycle == at) st.stage = 4;
          break;
        case 4:
          if (cycle < at + kWritebackCycle + 2) return;
          check_race(*b, race, st);
          st.stage = kRaceDone;
          break;
        default:
          break;
      }
    };
    s.running = [state]() { return state->stage < kRaceDone; };
    list.push_back(s);
  }
}

// ---------------------------------------------------------------------------
// SCENARIOS
// ---------------------------------------------------------------------------
#define NEED(field) {#field, &Cover::field}

std::vector<Scenario> build_scenarios(Bench& bench, std::mt19937_64& rng) {
  std::vector<Scenario> list;
  const uint32_t home = static_cast<uint32_t>(rng() % 2048);
  const uint32_t near = home % 64;  // reached by the aging walk in forced slots
  auto tag = [&rng]() { return static_cast<uint32_t>(rng() & 0xFFFFFF); };
  const bool small = kPairs <= 64;

  {
    Scenario s;
    s.name = "one_flow";
    s.packets = 70000;
    s.time_jump_chance = 0.0005;
    const Flow flow{home, tag()};
    s.flow = [flow](uint64_t) { return flow; };
    s.needs = {NEED(hit_next_slot), NEED(count_saturated), NEED(exp_phase), NEED(iat_saturated),
               NEED(not_keyed)};
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "four_in_one_set";
    s.packets = 20000;
    s.age_interval = 7;  // forced scanner slots in between
    s.age_timeout = 10;
    std::vector<Flow> flows;
    for (unsigned i = 0; i < 4; i++) flows.push_back({near, tag()});
    s.flow = [flows](uint64_t n) { return flows[n % 4]; };
    if (PIPE_WAYS >= 4) {
      s.needs = {NEED(hit_in_flight), NEED(scan_evict_in_flight)};
    } else {
      s.needs = {NEED(miss_evict_in_flight), NEED(scan_evict_in_flight)};
    }
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "two_alternating";
    s.packets = 20000;
    s.age_interval = 7;
    s.age_timeout = 10;
    std::vector<Flow> flows = {{near, tag()}, {near, tag()}};
    s.flow = [flows](uint64_t n) { return flows[n % 2]; };
    s.needs = {NEED(hit_in_flight), NEED(scan_evict_in_flight)};
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "every_packet_misses";
    s.packets = 20000;
    s.time_step_max = 1;  // equal arrivals make idle-time ties
    auto counter = std::make_shared<uint32_t>(0);
    s.flow = [home, counter](uint64_t n) {
      // One set at a time so the victim is often still in flight
      const uint32_t set = (n / 500) % 2 == 0 ? home : (home + 1 + (n / 1000)) % 2048;
      return Flow{set, 0x100000u + (*counter)++};
    };
    s.needs = {NEED(miss_evict), NEED(miss_evict_in_flight), NEED(victim_tie)};
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "new_flow_pairs";
    s.packets = 20000;
    auto counter = std::make_shared<uint32_t>(0);
    auto rng_local = std::make_shared<std::mt19937_64>(rng());
    auto current = std::make_shared<Flow>();
    s.flow = [counter, rng_local, current, small](uint64_t n) {
      if (n % 2 == 0) {
        const uint32_t set = small ? static_cast<uint32_t>((*rng_local)() % 2048)
                                   : static_cast<uint32_t>((*rng_local)() % 16);
        *current = Flow{set, (*counter)++};
      }
      return *current;
    };
    s.needs = {NEED(insert_then_hit), NEED(miss_evict)};
    list.push_back(s);
  }
  {
    // Evictions right behind a hit on the victim. Time stands still, so every
    // way has the same idle time and the victim is way 0. The flush walk
    // starts at set 0, so flush races use set 0 and empty the table.
    Scenario s;
    s.name = "evict_behind_hit";
    s.packets = 3000;
    s.rate = 0.0;
    s.not_keyed_chance = 0.0;
    auto step = std::make_shared<unsigned>(0);
    auto flows = std::make_shared<std::vector<Flow>>();
    auto next_tag = std::make_shared<uint32_t>(0x200000);
    Bench* b = &bench;
    s.flow = [](uint64_t) { return Flow{0, 0}; };
    s.hook = [b, step, flows, next_tag, small](uint64_t) {
      if (!b->pipe_quiet() || b->flush_busy()) return;
      b->freeze_time(true);
      const unsigned round = *step / 3;
      const unsigned phase = (*step)++ % 3;
      const bool flush_round = small || round < 3;
      const uint32_t set = flush_round ? 0 : round % 2048;
      if (phase == 0) {
        // Fill an empty set with one flow in every way
        flows->clear();
        for (unsigned w = 0; w < PIPE_WAYS; w++) {
          flows->push_back({set, (*next_tag)++});
          b->push(flows->back());
        }
      } else if (phase == 1) {
        // Hit on way 0, then a new flow whose victim is way 0
        b->push((*flows)[0]);
        const Flow intruder{set, (*next_tag)++};
        b->push(intruder);
        (*flows)[0] = intruder;
      } else if (flush_round) {
        // Hit on way 0 with the first flush op behind it
        b->push((*flows)[0]);
        b->request_flush();
      }
    };
    s.needs = {NEED(miss_evict_next_slot), NEED(scan_evict_next_slot), NEED(victim_tie)};
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "flush_one_flow";
    s.packets = small ? 20000 : 3 * kPairs * 64 / 3 + 20000;
    const Flow flow{home, tag()};
    s.flow = [flow](uint64_t) { return flow; };
    Bench* b = &bench;
    s.hook = [b](uint64_t) {
      if (b->issued() > 1000 && !b->flush_busy()) b->request_flush();
    };
    s.needs = {NEED(flushed), NEED(scan_evict_in_flight)};
    s.needs_forced = true;
    s.needs_flush_done = true;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "flush_four_in_one_set";
    s.packets = small ? 20000 : 3 * kPairs * 64 / 3 + 20000;
    std::vector<Flow> flows;
    for (unsigned i = 0; i < 4; i++) flows.push_back({home, tag()});
    s.flow = [flows](uint64_t n) { return flows[n % 4]; };
    Bench* b = &bench;
    s.hook = [b](uint64_t) {
      if (b->issued() > 1000 && !b->flush_busy()) b->request_flush();
    };
    s.needs = {NEED(flushed), NEED(scan_evict_in_flight)};
    s.needs_forced = true;
    s.needs_flush_done = true;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "aging_timeout_zero";
    s.packets = small ? 30000 : 100000;
    s.rate = 0.25;  // three quarters of the slots
    s.age_interval = 3;
    s.age_timeout = 0;
    std::vector<Flow> flows;
    for (unsigned i = 0; i < 16; i++) flows.push_back({(home + i / 4) % 2048, tag()});
    auto rng_local = std::make_shared<std::mt19937_64>(rng());
    s.flow = [flows, rng_local](uint64_t) { return flows[(*rng_local)() % flows.size()]; };
    s.needs = {NEED(aged), NEED(scan_evict_in_flight), NEED(hits)};
    s.needs_forced = true;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "aging_interval";
    s.packets = 20000;
    s.rate = 0.5;
    s.time_step_max = 40;
    s.age_interval = 97;
    s.age_timeout = 3000;
    std::vector<Flow> flows;
    for (unsigned i = 0; i < 24; i++) flows.push_back({(home + i / 3) % 2048, tag()});
    auto rng_local = std::make_shared<std::mt19937_64>(rng());
    s.flow = [flows, rng_local](uint64_t) { return flows[(*rng_local)() % flows.size()]; };
    s.needs = {NEED(hits)};
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "random_backpressure";
    s.packets = 60000;
    s.rate = 0.9;
    s.credit_rate = 0.35;
    s.stall_chance = 0.002;
    s.stall_max = 400;
    s.time_step_max = 8;
    s.time_jump_chance = 0.0002;
    s.not_keyed_chance = 0.05;
    s.age_interval = 50;
    s.age_timeout = 2000;
    const unsigned pool = small ? 24 : 600;
    const unsigned spread = small ? 2048 : 64;
    std::vector<Flow> flows;
    for (unsigned i = 0; i < pool; i++) {
      flows.push_back({static_cast<uint32_t>(rng() % spread), tag()});
    }
    auto rng_local = std::make_shared<std::mt19937_64>(rng());
    s.flow = [flows, rng_local](uint64_t) { return flows[(*rng_local)() % flows.size()]; };
    Bench* b = &bench;
    s.hook = [b](uint64_t cycle) {
      if (cycle % 20011 == 0) b->request_flush();
    };
    s.needs = {NEED(hits), NEED(miss_evict), NEED(aged), NEED(not_keyed)};
    s.needs_credit_block = true;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "reset_in_traffic";
    s.packets = 30000;
    s.rate = 0.95;
    s.credit_rate = 0.6;
    s.age_interval = 20;
    s.age_timeout = 200;
    std::vector<Flow> flows;
    for (unsigned i = 0; i < 40; i++) flows.push_back({static_cast<uint32_t>(rng() % 32), tag()});
    auto rng_local = std::make_shared<std::mt19937_64>(rng());
    s.flow = [flows, rng_local](uint64_t) { return flows[(*rng_local)() % flows.size()]; };
    Bench* b = &bench;
    s.hook = [b](uint64_t cycle) {
      if (cycle % 9973 == 5000) b->request_reset();
      if (cycle % 7919 == 100) b->request_flush();
    };
    s.needs = {NEED(hits)};
    list.push_back(s);
  }
  add_races(list, bench, rng);
  return list;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const BenchArgs args = bench_args(argc, argv);

  std::mt19937_64 rng(args.seed);
  Bench bench(args.seed);
  std::vector<Scenario> scenarios = build_scenarios(bench, rng);

  unsigned passed = 0;
  unsigned failed = 0;
  std::printf("update pipeline, %u sets x %u ways, seed %" PRIu64 "\n", PIPE_SETS, PIPE_WAYS,
              args.seed);
  for (Scenario& s : scenarios) {
    if (!args.only.empty() && s.name != args.only) continue;
    if (bench.run(s)) {
      passed++;
    } else {
      failed++;
    }
  }
  std::printf("pipe-%ux%u: %u passed, %u failed\n", PIPE_SETS, PIPE_WAYS, passed, failed);
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(
      ("coverage_pipe_" + std::to_string(PIPE_SETS) + "x" + std::to_string(PIPE_WAYS) + ".dat").c_str());
#endif
  return failed == 0 && passed > 0 ? 0 : 1;
}
