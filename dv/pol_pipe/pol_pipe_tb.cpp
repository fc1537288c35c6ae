#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../common/bench_args.h"
#include "Vkt_pol_pipe_tb.h"
#include "verilated.h"

namespace {

// Numbers of the specification
constexpr unsigned kSubs = 2;
constexpr unsigned kSets = 2048;  // sets of one sub-table
constexpr unsigned kWays = 6;
constexpr unsigned kClasses = 16;
constexpr unsigned kOutDepth = 16;
constexpr uint64_t kMaxLatency = 6;  // issue to push, cycles
constexpr uint64_t kStepNs = 1ull << 29;
constexpr uint64_t kTolMax = (1ull << 30) - 1;
constexpr unsigned kLenMax = 16383;
constexpr unsigned kSweepCycles = 2048;
constexpr unsigned kMaxErrors = 10;
constexpr unsigned kClassShift = 13;  // class field of kt_top's verdict

enum Colour : unsigned { kGreen = 0, kYellow = 1, kRed = 2 };
enum Cause : unsigned { kNone = 0, kCauseRed = 1, kCausePace = 2 };

// ---------------------------------------------------------------------------
// CONFIGURATION
// ---------------------------------------------------------------------------
struct Profile {
  uint32_t man = 0;
  uint32_t exp = 0;
  uint32_t tol = 0;
};

struct ClassMap {
  bool a_en = false;
  bool b_en = false;
  bool b_pacer = false;
  bool red_drop = false;
  Profile a;
  Profile b;
};

// A profile is accepted when 16383 * T + tolerance stays below 2^32 ns
bool profile_ok(const Profile& p) {
  unsigned __int128 lhs = (unsigned __int128)16383 * p.man << p.exp;
  lhs += (unsigned __int128)p.tol << 24;
  return lhs < ((unsigned __int128)1 << 56);
}

uint64_t increment(unsigned len, const Profile& p) {
  unsigned __int128 x = (unsigned __int128)len * p.man << p.exp;
  return (uint64_t)((x + (1u << 17)) >> 18);
}

// ---------------------------------------------------------------------------
// PACKETS AND RESULTS
// ---------------------------------------------------------------------------
struct Packet {
  uint64_t vrd = 0;
  unsigned cls = 0;
  bool keyed = true;
  uint32_t set[kSubs] = {0, 0};
  uint32_t tag = 0;
  unsigned len = 64;
  bool len_sat = false;
  uint64_t time_ns = 0;
  ClassMap map;
  uint64_t inc_a = 0;
  uint64_t inc_b = 0;
};

struct Result {
  uint64_t vrd = 0;
  unsigned colour = kGreen;
  bool drop = false;
  unsigned cause = kNone;
  bool a_applied = false;
  bool b_applied = false;
  bool pacer = false;
  bool shared = false;
  bool not_keyed = false;
  bool len_sat = false;
  uint32_t delay = 0;
  unsigned len = 0;

  bool operator==(const Result& o) const {
    return vrd == o.vrd && colour == o.colour && drop == o.drop && cause == o.cause &&
           a_applied == o.a_applied && b_applied == o.b_applied && pacer == o.pacer &&
           shared == o.shared && not_keyed == o.not_keyed && len_sat == o.len_sat &&
           delay == o.delay && len == o.len;
  }
};

std::string describe(const Result& r) {
  char buf[200];
  std::snprintf(buf, sizeof buf,
                "vrd %016" PRIx64 " colour %u drop %d cause %u A %d B %d pacer %d shared %d "
                "not_keyed %d len_sat %d delay %u len %u",
                r.vrd, r.colour, r.drop, r.cause, r.a_applied, r.b_applied, r.pacer, r.shared,
                r.not_keyed, r.len_sat, r.delay, r.len);
  return buf;
}

// ---------------------------------------------------------------------------
// REFERENCE: serial metering as the specification states it. Times are kept
// as exact integers in 1/64 ns, so the model needs no wrap and no scrubber.
// ---------------------------------------------------------------------------
using Tat = __int128;  // time near 2^64 ns still fits after the scale by 64

struct Context {
  bool valid = false;
  uint32_t tag = 0;
  Tat ta = 0;
  Tat tb = 0;
};

struct Counts {
  uint64_t hit_sub1 = 0;  // the reference's lookups, not compared with the design
  uint64_t insert_sub1 = 0;
  uint64_t tie = 0;
  uint64_t drop_red = 0;
  uint64_t drop_pace = 0;
  uint64_t shared = 0;
  uint64_t unmetered = 0;
  uint64_t not_keyed = 0;
  uint64_t len_sat = 0;
};

class Reference {
 public:
  Reference() : table_(kSubs * kSets) {}

  void clear() {
    for (auto& set : table_) set.fill(Context{});
    pairs_.fill(Context{});
  }

  static bool idle(const Context& c, Tat now) { return c.ta - now <= 0 && c.tb - now <= 0; }

  // Ways of a set that are valid and hold debt
  static unsigned busy(const std::array<Context, kWays>& set, Tat now) {
    unsigned n = 0;
    for (const auto& c : set) n += c.valid && !idle(c, now);
    return n;
  }

  Result meter(const Packet& p, Counts& counts) {
    const Tat now = (Tat)p.time_ns * 64;
    Result r;
    r.vrd = p.vrd;
    r.len = p.len;
    r.len_sat = p.len_sat;
    r.not_keyed = !p.keyed;
    if (!p.keyed) counts.not_keyed++;
    if (p.len_sat) counts.len_sat++;
    if (!p.map.a_en && !p.map.b_en) {
      counts.unmetered++;
      return r;
    }
    r.a_applied = p.map.a_en;
    r.b_applied = p.map.b_en;
    r.pacer = p.map.b_en && p.map.b_pacer;

    // Lookup
    Context* ctx = nullptr;
    bool fresh = false;
    if (p.keyed) {
      // A busy way with the tag in either candidate set, sub-table 0 first
      for (unsigned t = 0; t < kSubs && !ctx; t++)
        for (auto& c : table_[t * kSets + p.set[t]])
          if (!ctx && c.valid && c.tag == p.tag && !idle(c, now)) {
            ctx = &c;
            counts.hit_sub1 += t == 1;
          }
      // A miss takes the set with fewer busy ways, sub-table 0 on a tie, at
      // its idle way with the tag, else its lowest invalid way, else its
      // lowest idle way
      if (!ctx) {
        const unsigned busy0 = busy(table_[p.set[0]], now);
        const unsigned busy1 = busy(table_[kSets + p.set[1]], now);
        const unsigned t = busy1 < busy0 ? 1 : 0;
        counts.tie += busy0 == busy1;
        auto& set = table_[t * kSets + p.set[t]];
        for (auto& c : set)
          if (!ctx && c.valid && c.tag == p.tag) ctx = &c;
        for (auto& c : set)
          if (!ctx && !c.valid) ctx = &c;
        for (auto& c : set)
          if (!ctx && idle(c, now)) ctx = &c;
        fresh = ctx != nullptr;
        counts.insert_sub1 += fresh && t == 1;
      }
    }
    if (!ctx) {
      ctx = &pairs_[p.cls];
      r.shared = true;
      fresh = !ctx->valid;
      counts.shared++;
    }
    if (fresh) {
      ctx->valid = true;
      ctx->tag = p.tag;
      ctx->ta = now;
      ctx->tb = now;
    }

    // Colour
    const bool pol_a = p.map.a_en;
    const bool pol_b = p.map.b_en && !p.map.b_pacer;
    const bool pace = p.map.b_en && p.map.b_pacer;
    const bool conf_a = ctx->ta - now <= (Tat)p.map.a.tol * 64;
    const bool conf_b = ctx->tb - now <= (Tat)p.map.b.tol * 64;
    bool red = false;
    bool yellow = false;
    if (pol_a && pol_b) {
      red = !conf_b;
      yellow = conf_b && !conf_a;
    } else if (pol_a) {
      red = !conf_a;
    } else if (pol_b) {
      red = !conf_b;
    }
    r.colour = red ? kRed : (yellow ? kYellow : kGreen);

    Tat ta = std::max(ctx->ta, now);
    Tat tb = std::max(ctx->tb, now);
    if (red && p.map.red_drop) {
      r.drop = true;
      r.cause = kCauseRed;
      counts.drop_red++;
    } else if (pace) {
      const Tat rb = std::max(ctx->tb, now);
      if (rb - now > (Tat)p.map.b.tol * 64) {
        r.drop = true;
        r.cause = kCausePace;
        counts.drop_pace++;
      } else {
        r.delay = (uint32_t)((rb - now) >> 6);
        tb = rb + (Tat)p.inc_b;
      }
    }
    if (!r.drop) {
      if (!red && !yellow && pol_a) ta = std::max(ctx->ta, now) + (Tat)p.inc_a;
      if (!red && pol_b) tb = std::max(ctx->tb, now) + (Tat)p.inc_b;
    }
    ctx->ta = ta;
    ctx->tb = tb;
    return r;
  }

 private:
  std::vector<std::array<Context, kWays>> table_;
  std::array<Context, kClasses> pairs_;
};

// ---------------------------------------------------------------------------
// BENCH
// ---------------------------------------------------------------------------
struct Expect {
  uint64_t issue_cycle;
  Result result;
};

class Bench;
using Traffic = std::function<void(Bench&)>;

struct Scenario {
  std::string name;
  std::function<void(Bench&)> setup;
  Traffic traffic;  // called every cycle the join may accept a frame
  uint64_t cycles;
  std::function<bool(Bench&)> reached;  // the scenario's condition was met
  uint64_t reset_at = 0;                 // cycle of a reset in traffic, 0 for none
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng(seed), dut_(new Vkt_pol_pipe_tb) {}

  std::mt19937_64 rng;
  std::array<ClassMap, kClasses> classes;
  uint64_t time_ns = 0;
  unsigned ns_per_cycle = 2;
  double pop_rate = 1.0;
  uint64_t cycle = 0;
  uint64_t start = 0;      // first cycle of the scenario
  bool accepting = false;  // the join takes first beats
  Counts dut_counts;
  Counts ref_counts;
  uint64_t scrub_inv = 0;
  uint64_t time_steps_seen = 0;
  uint64_t time_steps_made = 0;
  uint64_t pushes = 0;
  uint64_t shared_results = 0;
  uint64_t yellow_results = 0;
  uint64_t max_delay = 0;
  uint64_t sweeps = 0;
  uint64_t scrubs_behind_write = 0;
  uint64_t scrubs_behind_write_sub[kSubs] = {0, 0};
  uint64_t dut_hits_sub1 = 0;  // lookups of the design, seen at c3
  uint64_t dut_inserts_sub1 = 0;
  unsigned errors = 0;

  uint64_t uniform(uint64_t lo, uint64_t hi) {
    return std::uniform_int_distribution<uint64_t>(lo, hi)(rng);
  }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng); }

  void error(const char* fmt, const std::string& a, const std::string& b = "") {
    if (errors++ < kMaxErrors) {
      std::printf("  cycle %" PRIu64 ": ", cycle);
      std::printf(fmt, a.c_str(), b.c_str());
      std::printf("\n");
    }
  }

  // The sub-table 1 set of a flow named by its sub-table 0 set. The map is
  // one to one, so flows of one tag never share only one candidate set.
  static uint32_t partner(uint32_t set) { return (set % kSets * 1103 + 517) % kSets; }

  // A frame arrives with its verdict; class cls
  void send(unsigned cls, bool keyed, uint32_t set, uint32_t tag, unsigned len = 64) {
    send_sets(cls, keyed, set % kSets, partner(set), tag, len);
  }

  void send_sets(unsigned cls, bool keyed, uint32_t set0, uint32_t set1, uint32_t tag,
                 unsigned len = 64) {
    if (!accepting || jumped_ || jumped_late_) return;
    Packet p;
    p.cls = cls;
    p.keyed = keyed;
    p.set[0] = set0 % kSets;
    p.set[1] = set1 % kSets;
    p.tag = tag & 0xFFFFFF;
    p.len_sat = len > kLenMax;
    p.len = std::min(len, kLenMax);
    p.time_ns = time_ns;
    p.map = classes[cls];
    p.inc_a = p.map.a_en ? increment(p.len, p.map.a) : 0;
    p.inc_b = p.map.b_en ? increment(p.len, p.map.b) : 0;
    p.vrd = (rng() & ~(0xFull << kClassShift)) | ((uint64_t)cls << kClassShift);
    pending_.push_back(p);
  }

  size_t pending() const { return pending_.size(); }
  unsigned scrub_sub() const { return dut_->scrub_sub_o; }
  unsigned scrub_set() const { return dut_->scrub_set_o; }
  unsigned scrub_way() const { return dut_->scrub_way_o; }
  size_t in_flight() const { return expect_.size(); }
  uint32_t next_tag = 0x10000;
  uint64_t mark_cycle = 0;  // scenario scratch
  uint32_t mark_set[kSubs] = {0, 0};
  uint32_t mark_tag = 0;
  uint32_t mark_count = 0;

  Profile random_profile(uint64_t max_tol) {
    Profile p;
    do {
      p.exp = (uint32_t)uniform(0, 25);
      p.man = (uint32_t)uniform(0, 0xFFFF);
      p.tol = (uint32_t)uniform(0, max_tol);
    } while (!profile_ok(p));
    return p;
  }

  void random_classes(uint64_t max_tol) {
    for (auto& c : classes) {
      c.a_en = chance(0.8);
      c.b_en = chance(0.6);
      c.b_pacer = chance(0.5);
      c.red_drop = chance(0.5);
      c.a = random_profile(max_tol);
      c.b = random_profile(max_tol);
    }
  }

  uint32_t max_tol() const {
    uint32_t m = 0;
    for (const auto& c : classes) m = std::max({m, c.a.tol, c.b.tol});
    return m;
  }

  void reset(unsigned cycles) {
    dut_->rst_ni = 0;
    pending_.clear();
    expect_.clear();
    out_level_ = 0;
    reserved_ = 0;
    reference_.clear();
    dut_counts = Counts{};
    ref_counts = Counts{};
    for (unsigned i = 0; i < cycles; i++) tick(false);
    dut_->rst_ni = 1;
  }

  // Wait out the sweep after reset
  bool wait_init() {
    for (unsigned i = 0; i < kSweepCycles + 16; i++) {
      tick(false);
      if (dut_->init_done_o) return true;
    }
    error("%s", "INIT_DONE never rose");
    return false;
  }

  // One clock cycle. Inputs change after the rising edge, as a register would.
  void tick(bool traffic_allowed, const Traffic* traffic = nullptr) {
    // the hold is a register, so its value for this cycle is already out
    accepting = dut_->rst_ni && !dut_->hold_first_o;
    if (traffic_allowed && traffic) (*traffic)(*this);
    drive();
    dut_->clk_i = 0;
    dut_->eval();
    sample();
    dut_->clk_i = 1;
    dut_->eval();
    if (jumped_late_ && dut_->rst_ni && !dut_->hold_first_o)
      error("%s", "first beats not held two cycles after a time step");
    cycle++;
    time_ns += ns_per_cycle;
    jumped_late_ = jumped_;
    jumped_ = false;
  }

  bool run(Scenario& s, bool do_reset) {
    errors = 0;
    if (do_reset) {
      reset(4);
      if (!wait_init()) return false;
    }
    dut_counts = Counts{};
    ref_counts = Counts{};
    scrub_inv = 0;
    time_steps_seen = 0;
    time_steps_made = 0;
    pushes = 0;
    shared_results = 0;
    yellow_results = 0;
    max_delay = 0;
    sweeps = 0;
    scrubs_behind_write = 0;
    scrubs_behind_write_sub[0] = scrubs_behind_write_sub[1] = 0;
    dut_hits_sub1 = 0;
    dut_inserts_sub1 = 0;
    mark_cycle = 0;
    mark_count = 0;
    ns_per_cycle = 2;
    pop_rate = 1.0;
    s.setup(*this);
    dut_->max_tol_i = max_tol();
    start = cycle;
    for (uint64_t i = 0; i < s.cycles && errors == 0; i++) {
      if (s.reset_at && i == s.reset_at) {
        reset(3);
        if (!wait_init()) break;
      }
      tick(true, &s.traffic);
    }
    // drain
    pop_rate = 1.0;
    for (unsigned i = 0; i < 20000 && (pending_.size() || expect_.size()); i++) tick(false);
    for (unsigned i = 0; i < 16; i++) tick(false);
    if (!pending_.empty() || !expect_.empty())
      error("%s", "traffic did not drain: " + std::to_string(pending_.size()) + " waiting, " +
                      std::to_string(expect_.size()) + " in flight");
    check_counts();
    if (s.reached && !s.reached(*this)) error("%s", "the scenario did not reach its condition");
    std::printf("%-26s %s: %" PRIu64 " results, %" PRIu64 " shared, %" PRIu64 " scrubbed, %" PRIu64
                " red drops, %" PRIu64 " pace drops, %" PRIu64 " steps, delay up to %" PRIu64 "\n",
                s.name.c_str(), errors ? "FAIL" : "pass", pushes, shared_results, scrub_inv,
                ref_counts.drop_red, ref_counts.drop_pace, time_steps_seen, max_delay);
    return errors == 0;
  }

  // A frame that starts in the cycle of the jump or the next may meet a
  // scrubbed context that serial application would not, which the
  // specification allows, so none is sent then.
  void step_time(int64_t delta_ns) {
    time_ns = (uint64_t)((int64_t)time_ns + delta_ns);
    time_steps_made++;
    jumped_ = true;
  }

 private:
  std::unique_ptr<Vkt_pol_pipe_tb> dut_;
  Reference reference_;
  std::deque<Packet> pending_;
  std::deque<Expect> expect_;
  unsigned out_level_ = 0;
  unsigned reserved_ = 0;
  bool hold_rate_q_ = false;
  bool jumped_ = false;
  bool jumped_late_ = false;

  static uint64_t tat_now(uint64_t ns) { return (ns & ((1ull << 40) - 1)) << 6; }

  void drive() {
    dut_->time_ns_i = time_ns;
    const bool valid = !pending_.empty();
    dut_->op_valid_i = valid;
    dut_->held_valid_i = valid;
    dut_->oldest_valid_i = pending_.size() > 1;
    dut_->join_empty_i = pending_.size() <= 1;
    dut_->oldest_now_i = pending_.size() > 1 ? tat_now(pending_[1].time_ns) : 0;
    dut_->out_credit_i = out_level_ + reserved_ < kOutDepth;
    if (valid) {
      const Packet& p = pending_.front();
      dut_->held_now_i = tat_now(p.time_ns);
      dut_->op_vrd_i = p.vrd;
      dut_->op_keyed_i = p.keyed;
      dut_->op_set0_i = p.set[0];
      dut_->op_set1_i = p.set[1];
      dut_->op_tag_i = p.tag;
      dut_->op_len_i = p.len;
      dut_->op_len_sat_i = p.len_sat;
      dut_->op_now_i = tat_now(p.time_ns);
      dut_->op_red_drop_i = p.map.red_drop;
      dut_->op_b_pacer_i = p.map.b_pacer;
      dut_->op_a_en_i = p.map.a_en;
      dut_->op_a_inc_i = p.inc_a;
      dut_->op_a_tol_i = p.map.a.tol;
      dut_->op_b_en_i = p.map.b_en;
      dut_->op_b_inc_i = p.inc_b;
      dut_->op_b_tol_i = p.map.b.tol;
    } else {
      // idle fields are random, as a register slice would leave them
      dut_->held_now_i = rng() & ((1ull << 46) - 1);
      dut_->op_vrd_i = rng();
      dut_->op_set0_i = rng() % kSets;
      dut_->op_set1_i = rng() % kSets;
      dut_->op_tag_i = rng() & 0xFFFFFF;
      dut_->op_now_i = rng() & ((1ull << 46) - 1);
    }
  }

  void sample() {
    if (!dut_->rst_ni) {
      hold_rate_q_ = false;
      return;
    }

    // The table is cleared from the start of a sweep after a time step
    if (dut_->hold_rate_o && !hold_rate_q_ && dut_->init_done_o) {
      if (!pending_.empty() || !expect_.empty())
        error("%s", "sweep started with packets in flight");
      reference_.clear();
      sweeps++;
    }
    hold_rate_q_ = dut_->hold_rate_o;

    if (dut_->evt_other_o) error("%s", "an event field of another unit is set");
    dut_counts.drop_red += dut_->evt_drop_red_o;
    dut_counts.drop_pace += dut_->evt_drop_pace_o;
    dut_counts.shared += dut_->evt_shared_o;
    dut_counts.unmetered += dut_->evt_unmetered_o;
    dut_counts.not_keyed += dut_->evt_not_keyed_o;
    dut_counts.len_sat += dut_->evt_len_sat_o;
    scrub_inv += __builtin_popcount(dut_->evt_scrub_inv_o);
    time_steps_seen += dut_->evt_time_step_o;
    scrubs_behind_write += dut_->scrub_behind_write_o;
    if (dut_->scrub_behind_write_o) scrubs_behind_write_sub[dut_->scrub_behind_write_sub_o & 1]++;
    if (dut_->look_o && !dut_->look_shared_o && dut_->look_sub_o) {
      dut_hits_sub1 += dut_->look_hit_o;
      dut_inserts_sub1 += !dut_->look_hit_o;
    }

    // Output queue
    if (dut_->out_push_o) {
      Result got;
      got.vrd = dut_->pvd_vrd_o;
      got.colour = dut_->pvd_colour_o;
      got.drop = dut_->pvd_drop_o;
      got.cause = dut_->pvd_cause_o;
      got.a_applied = dut_->pvd_a_applied_o;
      got.b_applied = dut_->pvd_b_applied_o;
      got.pacer = dut_->pvd_pacer_o;
      got.shared = dut_->pvd_shared_o;
      got.not_keyed = dut_->pvd_not_keyed_o;
      got.len_sat = dut_->pvd_len_sat_o;
      got.delay = dut_->pvd_delay_o;
      got.len = dut_->pvd_len_o;
      if (dut_->pvd_rsvd_o) error("%s", "reserved bits of the extended verdict are set");
      if (expect_.empty()) {
        error("unexpected result %s%s", describe(got));
      } else {
        const Expect e = expect_.front();
        expect_.pop_front();
        if (!(got == e.result)) error("result %s\n    expected %s", describe(got), describe(e.result));
        if (cycle - e.issue_cycle > kMaxLatency)
          error("%s", "result pushed " + std::to_string(cycle - e.issue_cycle) +
                          " cycles after issue");
        pushes++;
        shared_results += got.shared;
        yellow_results += got.colour == kYellow;
        max_delay = std::max<uint64_t>(max_delay, got.delay);
      }
      if (reserved_ == 0) error("%s", "push without a reserved entry");
      reserved_--;
      out_level_++;
    }
    if (out_level_ > 0 && chance(pop_rate)) out_level_--;

    // Issue
    if (dut_->op_ready_o) {
      if (pending_.empty()) {
        error("%s", "op taken while none is offered");
      } else {
        if (!dut_->out_reserve_o) error("%s", "op issued without reserving an output entry");
        Expect e{cycle, reference_.meter(pending_.front(), ref_counts)};
        expect_.push_back(e);
        pending_.pop_front();
      }
    }
    if (dut_->out_reserve_o) {
      if (out_level_ + reserved_ >= kOutDepth) error("%s", "reserve without a credit");
      reserved_++;
    }
  }

  void check_counts() {
    auto cmp = [&](const char* name, uint64_t dut, uint64_t ref) {
      if (dut != ref)
        error("%s", std::string(name) + " events " + std::to_string(dut) + ", expected " +
                        std::to_string(ref));
    };
    cmp("drop_red", dut_counts.drop_red, ref_counts.drop_red);
    cmp("drop_pace", dut_counts.drop_pace, ref_counts.drop_pace);
    cmp("shared", dut_counts.shared, ref_counts.shared);
    cmp("unmetered", dut_counts.unmetered, ref_counts.unmetered);
    cmp("not_keyed", dut_counts.not_keyed, ref_counts.not_keyed);
    cmp("len_sat", dut_counts.len_sat, ref_counts.len_sat);
    cmp("time_step", time_steps_seen, time_steps_made);
  }
};

// ---------------------------------------------------------------------------
// SCENARIOS
// ---------------------------------------------------------------------------
ClassMap policer_pair(Bench& b, uint32_t tol_a, uint32_t tol_b, bool red_drop) {
  ClassMap c;
  c.a_en = true;
  c.b_en = true;
  c.red_drop = red_drop;
  c.a = {40000, 6, tol_a};  // about 2.4 ns per byte
  c.b = {20000, 6, tol_b};
  (void)b;
  return c;
}

std::vector<Scenario> build_scenarios() {
  std::vector<Scenario> list;
  auto every_slot = [](Bench& b, std::function<void(Bench&)> f) {
    if (b.pending() < 2) f(b);
  };

  list.push_back({"same_flow_back_to_back",
                  [](Bench& b) {
                    b.random_classes(2000);
                    b.classes[3] = policer_pair(b, 300, 900, false);
                    b.classes[4] = b.classes[3];
                    b.classes[4].b_pacer = true;
                  },
                  [=](Bench& b) {
                    every_slot(b, [](Bench& x) { x.send(x.chance(0.5) ? 3 : 4, true, 77, 0xABCDE); });
                  },
                  // one packet a slot but for a scrub slot after every 63
                  20000, [](Bench& b) {
                    return b.yellow_results > 0 && b.max_delay > 0 && b.pushes >= 20000 / 3 * 63 / 64;
                  }});

  // The model's counterexamples: a new flow's second packet right behind its
  // first, two not-keyed packets of one class, and a scrub visit of the way
  // that the packet one slot ahead has just inserted.
  list.push_back({"new_flow_back_to_back",
                  [](Bench& b) {
                    for (auto& c : b.classes) c = policer_pair(b, 50, 200, false);
                  },
                  [](Bench& b) {
                    if (b.pending() == 0) {
                      const uint32_t set = (uint32_t)b.uniform(0, 7);
                      b.send(1, true, set, b.next_tag);
                      b.send(1, true, set, b.next_tag++);
                    }
                  },
                  20000, [](Bench& b) { return b.ref_counts.shared == 0; }});

  list.push_back({"not_keyed_back_to_back",
                  [](Bench& b) {
                    for (auto& c : b.classes) c = policer_pair(b, 50, 200, true);
                    b.classes[7].b_pacer = true;
                  },
                  [=](Bench& b) {
                    every_slot(b, [](Bench& x) { x.send(x.chance(0.8) ? 7 : 6, false, 0, 0, 700); });
                  },
                  20000, [](Bench& b) { return b.ref_counts.drop_red > 0; }});

  list.push_back({"scrub_behind_insert",
                  [](Bench& b) {
                    // one frame leaves more debt than the tolerance allows
                    for (auto& c : b.classes) {
                      c = ClassMap{};
                      c.a_en = true;
                      c.red_drop = true;
                      c.a = {65535, 10, 1};
                    }
                  },
                  [](Bench& b) {
                    // A new flow issues while the scrubber points at way 0 of
                    // one of its candidate sets, then comes back while its
                    // debt is still open. For a set of sub-table 1, a flow
                    // sent just ahead into the new flow's sub-table 0 set
                    // makes that set the busier one.
                    if (b.pending() || b.in_flight()) return;
                    const uint64_t since = b.cycle - b.mark_cycle;
                    if (b.mark_cycle && since == 30) {
                      b.send_sets(0, true, b.mark_set[0], b.mark_set[1], b.mark_tag);
                    } else if ((b.mark_cycle == 0 || since > 60) && b.scrub_way() == 0) {
                      const uint32_t other = (b.scrub_set() + 700 + b.mark_count++ % 600) % kSets;
                      b.mark_tag = b.next_tag++;
                      b.mark_cycle = b.cycle;
                      if (b.scrub_sub() == 0) {
                        b.mark_set[0] = b.scrub_set();
                        b.mark_set[1] = other;
                      } else {
                        b.mark_set[0] = other;
                        b.mark_set[1] = b.scrub_set();
                        b.send_sets(0, true, other, (other + 5) % kSets, b.next_tag++);
                      }
                      b.send_sets(0, true, b.mark_set[0], b.mark_set[1], b.mark_tag);
                    }
                  },
                  // the scrubber reaches sub-table 1 after 12,288 visits
                  150000, [](Bench& b) {
                    return b.scrubs_behind_write_sub[0] > 0 && b.scrubs_behind_write_sub[1] > 0 &&
                           b.ref_counts.drop_red > 0 && b.dut_hits_sub1 > 0;
                  }});

  list.push_back({"four_flows_one_set",
                  [](Bench& b) {
                    b.random_classes(3000);
                    b.classes[2] = policer_pair(b, 500, 1500, true);
                  },
                  [=](Bench& b) {
                    every_slot(b, [](Bench& x) {
                      x.send(x.chance(0.7) ? 2 : (unsigned)x.uniform(0, 15), true, 1234,
                             0x100 + (uint32_t)x.uniform(0, 3), (unsigned)x.uniform(60, 1500));
                    });
                  },
                  20000, nullptr});

  // Sixteen flows of one pair of candidate sets with lasting debt: twelve
  // hold both sets and the others go to the shared pair.
  list.push_back({"twelve_busy_ways",
                  [](Bench& b) {
                    for (auto& c : b.classes) c = policer_pair(b, 20000, 60000, false);
                    b.ns_per_cycle = 1;
                  },
                  [=](Bench& b) {
                    every_slot(b, [](Bench& x) {
                      x.send((unsigned)x.uniform(0, 1), true, 4095, (uint32_t)x.uniform(0, 15),
                             (unsigned)x.uniform(500, 9000));
                    });
                  },
                  20000, [](Bench& b) { return b.shared_results > 0 && b.ref_counts.insert_sub1 > 0; }});

  // Flows that share their sub-table 0 set and not their sub-table 1 set,
  // and flows that share their sub-table 1 set and not their sub-table 0 set,
  // back to back. Twenty flows on one shared set leave it full, so later
  // ones go to their own set of the other sub-table.
  list.push_back({"one_shared_set",
                  [](Bench& b) {
                    b.random_classes(2000);
                    for (unsigned i = 0; i < 8; i++) b.classes[i] = policer_pair(b, 400, 1200, false);
                    b.classes[1].b_pacer = true;
                  },
                  [=](Bench& b) {
                    every_slot(b, [](Bench& x) {
                      const uint32_t k = (uint32_t)x.uniform(0, 39);
                      const uint32_t len = (unsigned)x.uniform(64, 1500);
                      const unsigned cls = (unsigned)x.uniform(0, 9);
                      if (k < 20)
                        x.send_sets(cls, true, 300, 1000 + k, 0x5000 + k, len);
                      else
                        x.send_sets(cls, true, 600 + k, 1500, 0x5000 + k, len);
                    });
                  },
                  30000, [](Bench& b) {
                    return b.ref_counts.insert_sub1 > 0 && b.ref_counts.hit_sub1 > 0 &&
                           b.dut_inserts_sub1 > 0 && b.dut_hits_sub1 > 0;
                  }});

  // Twelve flows of the candidate sets (1601, 1602) fill both with debt
  // that lasts the whole run. No earlier scenario leaves a flow in either
  // set. New flows whose sub-table 0 set is 1601 then go to
  // their own set of sub-table 1, and their next packets, right behind and
  // later, hit there.
  list.push_back({"sub1_insert_then_hit",
                  [](Bench& b) {
                    for (auto& c : b.classes) {
                      c = ClassMap{};
                      c.a_en = true;
                      c.a = {62500, 21, 1000000};  // about 1 Mb/s, 1 ms tolerance
                    }
                  },
                  [](Bench& b) {
                    if (b.pending()) return;
                    if (b.mark_count < 12) {
                      b.send_sets(2, true, 1601, 1602, 0x9000 + b.mark_count++, 9000);
                    } else if ((b.cycle - b.start) % 30 == 0) {
                      const uint32_t flow = (uint32_t)b.uniform(0, 7);
                      b.send_sets(3, true, 1601, 1950 + flow, 0xA000 + flow, 64);
                      if (b.chance(0.5)) b.send_sets(3, true, 1601, 1950 + flow, 0xA000 + flow, 64);
                    }
                  },
                  6000, [](Bench& b) {
                    return b.ref_counts.insert_sub1 >= 14 && b.ref_counts.hit_sub1 > 0 &&
                           b.dut_hits_sub1 > 0 && b.ref_counts.shared == 0;
                  }});

  // Flows spread by random candidate sets over the whole table, in rotation.
  // A 1 Mb/s policer and a pacer leave every flow in debt for far longer
  // than a round, so the contexts fill.
  auto rotation = [](uint32_t flows, double max_shared) {
    return Scenario{
        "rotation_" + std::to_string(flows),
        [](Bench& b) {
          for (auto& c : b.classes) {
            c = ClassMap{};
            c.a_en = true;
            c.b_en = true;
            c.b_pacer = true;
            c.a = {62500, 21, 200};      // about 1 Mb/s
            c.b = {64000, 19, 1000000};  // 4 Mb/s, 1 ms horizon
          }
          b.mark_count = 0;
        },
        [flows](Bench& b) {
          if (b.pending() >= 2) return;
          const uint64_t k = b.mark_count++ % flows;
          const uint64_t h = (k + 1) * 0x9E3779B97F4A7C15ull;
          b.send_sets((unsigned)(k % 16), true, (uint32_t)(h >> 20), (uint32_t)(h >> 40),
                      0x100000 + (uint32_t)k, 64);
        },
        (uint64_t)flows * 3 * 3 + 100, [flows, max_shared](Bench& b) {
          std::printf("  %u flows: %" PRIu64 " of %" PRIu64 " packets on shared pairs\n", flows,
                      b.shared_results, b.pushes);
          return b.pushes >= flows * 2 && b.shared_results <= max_shared * b.pushes;
        }};
  };
  list.push_back(rotation(16384, 0.001));
  list.push_back(rotation(20000, 1.0));

  list.push_back({"scrub_meets_packet",
                  [](Bench& b) {
                    b.random_classes(200);
                    b.ns_per_cycle = 40;
                  },
                  [](Bench& b) {
                    // sparse packets leave slots to the scrubber, which walks
                    // sets 0 to 3 while packets use them
                    if (b.chance(0.25) && b.pending() < 2)
                      b.send((unsigned)b.uniform(0, 15), true, (uint32_t)b.uniform(0, 3),
                             (uint32_t)b.uniform(0, 5), (unsigned)b.uniform(40, 400));
                  },
                  400000, [](Bench& b) { return b.scrub_inv > 0; }});

  list.push_back({"idle_beyond_tat_range",
                  [](Bench& b) {
                    for (auto& c : b.classes) c = policer_pair(b, 100, 100, false);
                    b.classes[5].b_pacer = true;
                    b.ns_per_cycle = 2;
                  },
                  [](Bench& b) {
                    // a burst that leaves debt, 2^40 ns of silence at 2^20 ns a
                    // cycle, then the same flows again
                    const uint64_t age = b.cycle - b.start;
                    if (age < 3000 || age > 3000 + (1u << 20)) {
                      b.ns_per_cycle = 2;
                      if (b.pending() < 2)
                        b.send(b.chance(0.5) ? 5 : 6, true, 42 + (uint32_t)b.uniform(0, 1),
                               0x77 + (uint32_t)b.uniform(0, 1), 1500);
                    } else {
                      b.ns_per_cycle = 1u << 20;
                    }
                  },
                  3000 + (1u << 20) + 6000, [](Bench& b) { return b.scrub_inv > 0; }});

  list.push_back({"tolerance_and_horizon_limits",
                  [](Bench& b) {
                    // the largest byte time that the largest tolerance allows,
                    // so increments and delays come near 2^38 units and H
                    Profile big{65535, 31, (uint32_t)kTolMax};
                    while (!profile_ok(big)) big.man--;
                    Profile steep{65535, 31, 0};
                    while (!profile_ok(steep)) steep.man--;
                    const Profile loose{1, 0, (uint32_t)kTolMax};
                    // a 16,383-byte frame adds a quarter of the largest horizon
                    const Profile pacer{32768, 23, (uint32_t)kTolMax};
                    for (unsigned i = 0; i < kClasses; i++) {
                      ClassMap& c = b.classes[i];
                      c.a_en = i % 4 != 3;
                      c.b_en = true;
                      c.b_pacer = i % 4 != 0;
                      c.red_drop = i % 4 == 2;
                      c.a = i % 4 == 0 ? steep : big;
                      c.b = i % 4 == 0 ? loose : (i % 4 == 2 ? big : pacer);
                    }
                  },
                  [=](Bench& b) {
                    every_slot(b, [](Bench& x) {
                      x.send((unsigned)x.uniform(0, 15), true, 9, (uint32_t)x.uniform(0, 2),
                             x.chance(0.5) ? 20000 : (unsigned)x.uniform(64, kLenMax));
                    });
                  },
                  30000, [](Bench& b) { return b.ref_counts.drop_pace > 0 && b.max_delay > (1u << 29); }});

  list.push_back({"colour_boundaries",
                  [](Bench& b) {
                    // byte times of whole TAT units and tolerances of a few ns
                    // put d(TAT, now) right at tau * 64 often
                    for (auto& c : b.classes) {
                      c.a_en = true;
                      c.b_en = b.chance(0.8);
                      c.b_pacer = b.chance(0.3);
                      c.red_drop = b.chance(0.5);
                      c.a = {(uint32_t)(1u << 12) * (uint32_t)b.uniform(1, 4), 12,
                             (uint32_t)b.uniform(0, 3)};
                      c.b = {(uint32_t)(1u << 12) * (uint32_t)b.uniform(1, 4), 12,
                             (uint32_t)b.uniform(0, 3)};
                    }
                    b.ns_per_cycle = 1;
                  },
                  [=](Bench& b) {
                    every_slot(b, [](Bench& x) {
                      x.send((unsigned)x.uniform(0, 15), true, (uint32_t)x.uniform(0, 1),
                             (uint32_t)x.uniform(0, 2), (unsigned)x.uniform(1, 3));
                    });
                  },
                  30000, [](Bench& b) { return b.yellow_results > 0; }});

  list.push_back({"unmetered_and_not_keyed",
                  [](Bench& b) {
                    b.random_classes(1000);
                    for (unsigned i = 0; i < 4; i++) b.classes[i].a_en = b.classes[i].b_en = false;
                  },
                  [=](Bench& b) {
                    every_slot(b, [](Bench& x) {
                      x.send((unsigned)x.uniform(0, 7), x.chance(0.5), (uint32_t)x.uniform(0, 2),
                             (uint32_t)x.uniform(0, 3), (unsigned)x.uniform(64, 17000));
                    });
                  },
                  20000, [](Bench& b) { return b.ref_counts.unmetered > 0; }});

  list.push_back({"output_credit_starvation",
                  [](Bench& b) { b.random_classes(1000); },
                  [=](Bench& b) {
                    const uint64_t phase = (b.cycle - b.start) % 3000;
                    b.pop_rate = phase < 1000 ? 0.0 : (phase < 2000 ? 0.05 : 1.0);
                    every_slot(b, [](Bench& x) {
                      x.send((unsigned)x.uniform(0, 15), true, (uint32_t)x.uniform(0, 7),
                             (uint32_t)x.uniform(0, 5));
                    });
                  },
                  12000, nullptr});

  list.push_back({"time_steps_in_traffic",
                  [](Bench& b) { b.random_classes(5000); },
                  [=](Bench& b) {
                    const uint64_t phase = (b.cycle - b.start) % 20000;
                    if (phase == 5000) b.step_time((int64_t)kStepNs + 1 + (int64_t)b.uniform(0, 1000));
                    if (phase == 15000) b.step_time(-(int64_t)b.uniform(1, 1u << 20));
                    if (b.chance(0.6) && b.pending() < 8)
                      b.send((unsigned)b.uniform(0, 15), b.chance(0.9), (uint32_t)b.uniform(0, 3),
                             (uint32_t)b.uniform(0, 5));
                  },
                  40000, [](Bench& b) { return b.sweeps == 4; }});

  list.push_back({"time_near_top",
                  [](Bench& b) {
                    // 2^28 ns below the end of the 64-bit range; the jump there
                    // is itself a time step
                    b.random_classes(3000);
                    b.step_time((int64_t)(~0ull - (1ull << 28) - b.time_ns));
                  },
                  [=](Bench& b) {
                    every_slot(b, [](Bench& x) {
                      x.send((unsigned)x.uniform(0, 15), true, (uint32_t)x.uniform(0, 3),
                             (uint32_t)x.uniform(0, 5));
                    });
                  },
                  20000, [](Bench& b) { return b.pushes > 5000; }});

  list.push_back({"time_back_to_start",
                  [](Bench& b) {
                    b.random_classes(3000);
                    b.step_time(-(int64_t)(b.time_ns - 1000));
                  },
                  [=](Bench& b) {
                    every_slot(b, [](Bench& x) {
                      x.send((unsigned)x.uniform(0, 15), true, (uint32_t)x.uniform(0, 3),
                             (uint32_t)x.uniform(0, 5));
                    });
                  },
                  20000, [](Bench& b) { return b.pushes > 5000; }});

  list.push_back({"random_traffic",
                  [](Bench& b) {
                    b.random_classes(b.uniform(0, 1) ? 100 : 100000);
                    b.ns_per_cycle = (unsigned)b.uniform(1, 8);
                  },
                  [=](Bench& b) {
                    b.pop_rate = 0.7;
                    if (b.chance(0.8) && b.pending() < 6)
                      b.send((unsigned)b.uniform(0, 15), b.chance(0.9), (uint32_t)b.uniform(0, 15),
                             (uint32_t)b.uniform(0, 9), (unsigned)b.uniform(1, 17000));
                  },
                  100000, nullptr});
  // Keys that share one candidate set and the tag, in crowded sets that the
  // scrubber visits in both sub-tables. The reference never scrubs, so any
  // scrub that changed a later outcome or shared flag would show here.
  list.push_back({"scrub_free_placement",
                  [](Bench& b) {
                    b.random_classes(200);
                    // about 4 ns a byte, so a large frame leaves microseconds of debt
                    for (unsigned c = 0; c < kClasses; c += 2) {
                      b.classes[c] = policer_pair(b, 300, 5000, c % 4 == 0);
                      b.classes[c].a = {65535, 10, 300};
                      b.classes[c].b = {65535, 10, 5000};
                      b.classes[c].b_pacer = c % 4 == 2;
                    }
                    b.ns_per_cycle = 4;
                  },
                  [](Bench& b) {
                    // crowded stretches that fill the sets, and quiet ones in
                    // which flows go idle and the scrubber walks the table
                    const double rate = (b.cycle / 20000) % 2 ? 0.02 : 0.2;
                    if (b.chance(rate) && b.pending() < 2)
                      b.send_sets((unsigned)b.uniform(0, 15), true, (uint32_t)b.uniform(0, 1),
                                  (uint32_t)b.uniform(0, 1), 0x200 + (uint32_t)b.uniform(0, 7),
                                  (unsigned)b.uniform(40, 1500));
                  },
                  400000, [](Bench& b) {
                    return b.scrub_inv > 0 && b.ref_counts.shared > 0 && b.dut_hits_sub1 > 0 &&
                           b.dut_inserts_sub1 > 0;
                  }});

  // A flow X leaves an idle way in sub-table 0 just ahead of the scrubber,
  // and a key Y that shares X's sub-table 1 set and tag then holds debt
  // there. Once the scrubber has passed X's way, X sends again and meets Y's
  // debt, whether or not its idle way was scrubbed. The reference never
  // scrubs.
  list.push_back({"scrub_idle_tag_twin",
                  [](Bench& b) {
                    for (auto& c : b.classes) {
                      c = ClassMap{};
                      c.a_en = true;
                      c.red_drop = true;
                      c.a = {1, 0, 100};  // an increment of zero, idle at once
                    }
                    b.classes[0].a = {65535, 10, 100};  // about 4 ns a byte
                    b.classes[0].red_drop = false;
                    b.ns_per_cycle = 2;
                  },
                  [](Bench& b) {
                    if (b.pending() || b.in_flight()) return;
                    const uint32_t at = b.scrub_set();
                    if (b.mark_count == 0 && b.scrub_sub() == 0 && at + 60 < kSets) {
                      const uint32_t busy_set = (at + 1000) % kSets;
                      b.mark_set[0] = at + 40;
                      b.mark_set[1] = (uint32_t)b.uniform(0, kSets - 1);
                      b.mark_tag = b.next_tag++;
                      b.send_sets(0, true, busy_set, (b.mark_set[1] + 7) % kSets, b.next_tag++, 1500);
                      b.send_sets(1, true, b.mark_set[0], b.mark_set[1], b.mark_tag);
                      b.send_sets(0, true, busy_set, b.mark_set[1], b.mark_tag, 1500);
                      b.mark_count = 1;
                    } else if (b.mark_count == 1 && (b.scrub_sub() == 1 || at > b.mark_set[0] + 1)) {
                      b.send_sets(1, true, b.mark_set[0], b.mark_set[1], b.mark_tag);
                      b.mark_count = 0;
                    }
                  },
                  40000, [](Bench& b) {
                    return b.scrub_inv > 0 && b.dut_hits_sub1 > 0 && b.ref_counts.drop_red > 0;
                  }});

  return list;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const BenchArgs args = bench_args(argc, argv);

  Bench bench(args.seed);
  bench.time_ns = bench.uniform(0, 1ull << 44);
  std::vector<Scenario> scenarios = build_scenarios();
  unsigned passed = 0;
  unsigned failed = 0;
  std::printf("policer pipeline, seed %" PRIu64 "\n", args.seed);

  bench.reset(4);
  bool first = true;
  for (Scenario& s : scenarios) {
    if (!args.only.empty() && s.name != args.only) continue;
    if (bench.run(s, first)) {
      passed++;
    } else {
      failed++;
    }
    first = false;
  }

  // Reset in the middle of traffic, then traffic again on the cleared table
  if (args.only.empty() || args.only == "reset_in_traffic") {
    Scenario busy{"reset_in_traffic",
                  [](Bench& b) { b.random_classes(3000); },
                  [](Bench& b) {
                    if (b.pending() < 4)
                      b.send((unsigned)b.uniform(0, 15), true, (uint32_t)b.uniform(0, 3),
                             (uint32_t)b.uniform(0, 5));
                  },
                  10000, nullptr, 4001};
    (bench.run(busy, false) ? passed : failed)++;
  }

  std::printf("pol-pipe: %u passed, %u failed\n", passed, failed);
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(
      ("coverage_pol_pipe_" + std::to_string(args.seed) + ".dat").c_str());
#endif
  return failed == 0 && passed > 0 ? 0 : 1;
}
