#include "ka_env.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <set>

#include "Vkt_acl_top.h"
#include "kt_acl_regs.h"
#include "verilated.h"
#include "verilated_vpi.h"

namespace ka_tb {

namespace {

constexpr unsigned kResetRelease = 2;  // cycles from rst_ni high to the internal reset's release
constexpr unsigned kSettleCycles = 8;  // longer than any counter's delay
constexpr uint64_t kApbTimeout = 4000;

unsigned kept_lanes(uint32_t keep) {
  unsigned lanes = 0;
  while (lanes < 32 && ((keep >> lanes) & 1)) ++lanes;
  return lanes;
}

}  // namespace

// SOURCE
void Source::clear() {
  queue_.clear();
  active_ = false;
  presenting_ = false;
  beat_ = 0;
}

void Source::set_pacing(Pacing pacing, double mean_gap, uint64_t cycle) {
  pacing_ = pacing;
  mean_gap_ = mean_gap;
  next_start_ = double(cycle);
}

bool Source::offer(uint64_t cycle, std::mt19937_64 &rng, Beat &beat) {
  if (presenting_) {
    beat = current_;
    return true;
  }
  if (active_) {
    if (beat_gap_ > 0 && std::uniform_real_distribution<double>(0, 1)(rng) < beat_gap_) return false;
  } else {
    if (queue_.empty()) {
      next_start_ = std::max(next_start_, double(cycle));
      return false;
    }
    if (pacing_ == Pacing::random_gaps && mean_gap_ > 0) {
      if (!gap_drawn_) {
        gap_until_ = cycle + uint64_t(std::exponential_distribution<double>(1.0 / mean_gap_)(rng));
        gap_drawn_ = true;
      }
      if (cycle < gap_until_) return false;
      gap_drawn_ = false;
    }
    if (pacing_ == Pacing::line_rate) {
      if (double(cycle) + 1e-9 < next_start_) return false;
      next_start_ += harness::wire_cycles(queue_.front().bytes.size());
    }
    frame_ = std::move(queue_.front());
    queue_.pop_front();
    active_ = true;
    beat_ = 0;
  }

  // Lanes past the end of the frame carry junk, which m_pkt must pass unchanged
  harness::beat_words(frame_.bytes, beat_, rng, current_.data);
  current_.keep = int(beat_) == frame_.keep_beat ? frame_.keep_value : tb::legal_keep(frame_, beat_);
  current_.user = beat_ == 0 ? frame_.port : uint8_t(rng() & 3);
  current_.last = beat_ + 1 == frame_.beats();
  presenting_ = true;
  beat = current_;
  return true;
}

void Source::accepted() {
  presenting_ = false;
  ++beat_;
  if (current_.last) active_ = false;
}

// APB PORT
struct ApbPort {
  enum class State { idle, setup, access } state = State::idle;
  struct Op {
    unsigned handle = 0;
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0xF;
    uint8_t prot = 0;
    uint64_t start = 0;
    bool read_data_given = false;  // data and access_data set by the test
    uint32_t access_data = 0;
  };
  std::deque<Op> queue;
  Op op;
  unsigned next_handle = 1;
  std::vector<ApbResult> results{ApbResult{}};

  unsigned post(bool write, uint16_t addr, uint32_t data, uint8_t strb) {
    const unsigned handle = next_handle++;
    results.push_back({});
    queue.push_back({handle, write, addr, data, strb});
    return handle;
  }
  unsigned post_read(uint16_t addr, uint32_t setup_data, uint32_t access_data) {
    const unsigned handle = post(false, addr, setup_data, 0);
    queue.back().read_data_given = true;
    queue.back().access_data = access_data;
    return handle;
  }
  uint32_t wdata(uint64_t cycle) const {
    if (op.write || state != State::access) return op.data;
    return op.read_data_given ? op.access_data : harness::read_pwdata(op.data, cycle);
  }
  bool idle() const { return queue.empty() && state == State::idle; }
  void abort(uint64_t cycle) {
    if (state != State::idle) results[op.handle] = {0, true, op.start, cycle, true};
    for (const Op &pending : queue) results[pending.handle] = {0, true, cycle, cycle, true};
    queue.clear();
    state = State::idle;
  }
};

// CONSTRUCTION
Env::Env(const Options &options)
    : harness::Log(cycle_, options.error_limit),
      options_(options),
      rng_(harness::test_seed(options.seed, options.test_name)) {
  context_ = harness::new_context(rng_);
  dut_ = std::make_unique<Vkt_acl_top>(context_.get(), "tb");
  apb_ = std::make_unique<ApbPort>();
  trace_ = std::getenv("KA_TRACE") != nullptr;

  context_->assertOn(false);
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  assert_reset();
  step(1);
  context_->assertOn(true);
  step(5);
  release_reset();
  step(kResetRelease);
}

Env::~Env() {
  if (dut_) dut_->final();
}

void Env::figure(const std::string &name, double value, const char *unit) {
  std::printf("figure: %s: %-44s %14.3f %s\n", options_.test_name.c_str(), name.c_str(), value, unit);
}

// CLOCK
void Env::step(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) {
    if (cycle_ >= watchdog_) throw Abort{"watchdog expired at cycle " + std::to_string(cycle_)};
    drive();
    dut_->eval();
    if (rst_n_) check_ready_independent();
    sample();
    context_->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk_i = 0;
    ++cycle_;
  }
}

bool Env::wait_until(const std::function<bool()> &predicate, uint64_t timeout, const std::string &what) {
  return harness::wait_until(*this, predicate, timeout, what);
}

// RESET
void Env::assert_reset() {
  rst_n_ = false;
  source_.clear();
  apb_->abort(cycle_);
  expected_.clear();
  pkt_expected_.clear();
  commits_posted_.clear();
  in_frame_ = false;
  last_pkt_valid_ = false;
  last_avd_valid_ = false;
}

void Env::release_reset() {
  rst_n_ = true;
  release_cycle_ = cycle_;
  generations_.reset({});
  image_.roots = {ka::Node{}.word(), ka::Node{}.word()};
  image_.quota = {0, 0};
  image_.defaults = {};
  port_mode_ = false;
  port_mode_pending_ = false;
  last_generation_ = -1;
  counts_ = {};
  rule_rows_ = 0;
  stalls_ = 0;
  count_history_.clear();
  counters_written_ = false;
  // Rows written before the reset may or may not be in memory, and a pending
  // one may be lost, so the image keeps none of them
  for (auto &level : image_.nodes) std::fill(level.begin(), level.end(), -1);
  std::fill(image_.rules.begin(), image_.rules.end(), std::nullopt);
}

void Env::reset(unsigned low_cycles) {
  assert_reset();
  step(low_cycles);
  release_reset();
}

// TRAFFIC
void Env::send(const std::vector<Frame> &frames) {
  for (const Frame &frame : frames) send(frame);
}

bool Env::traffic_idle() const { return source_.idle() && !in_frame_ && expected_.empty() && pkt_expected_.empty(); }

// APB
unsigned Env::post(bool write, uint16_t addr, uint32_t data, uint8_t strb) { return apb_->post(write, addr, data, strb); }
unsigned Env::post_read(uint16_t addr, uint32_t setup_data, uint32_t access_data) {
  return apb_->post_read(addr, setup_data, access_data);
}
bool Env::posted_done(unsigned handle) const { return apb_->results[handle].done; }
ApbResult Env::posted(unsigned handle) const { return apb_->results[handle]; }
bool Env::apb_idle() const { return apb_->idle(); }

uint32_t Env::read(uint16_t addr) {
  const unsigned handle = post(false, addr);
  if (!wait_until([&] { return posted_done(handle); }, kApbTimeout, "an APB read"))
    throw Abort{"APB read did not complete"};
  return posted(handle).data;
}

bool Env::write(uint16_t addr, uint32_t data, uint8_t strb) {
  const unsigned handle = post(true, addr, data, strb);
  if (!wait_until([&] { return posted_done(handle); }, kApbTimeout, "an APB write"))
    throw Abort{"APB write did not complete"};
  return posted(handle).slverr;
}

uint64_t Env::read_counter(unsigned counter) {
  const uint32_t low = read(uint16_t(KA_REG_COUNTER_LO(counter)));
  const uint32_t high = read(uint16_t(KA_REG_COUNTER_HI(counter)));
  return uint64_t(high) << 32 | low;
}

void Env::set_port_mode(bool on) {
  expect(!write(KA_REG_CTRL, on ? 1 : 0), "CTRL write got PSLVERR");
}

// PROGRAMMING
void Env::write_node(unsigned level, unsigned index, const ka::Node &node) {
  const uint64_t word = node.word();
  expect(!write(KA_REG_NODE_INDEX, KA_NODE_INDEX_WORD(level, index)), "NODE_INDEX write got PSLVERR");
  expect(!write(KA_REG_NODE_LO, KA_NODE_LO(word)), "NODE_LO write got PSLVERR");
  const bool slverr = write(KA_REG_NODE_HI, KA_NODE_HI(word));
  expect(!slverr, "NODE_HI of level %u index %u (0x%010llx) got PSLVERR", level, index, (unsigned long long)word);
  if (!slverr) image_.nodes[level][index] = int64_t(word);
}

void Env::write_rule(unsigned slot, const ka::Rule &rule) {
  const auto words = ka::rule_words(rule);
  expect(!write(KA_REG_RULE_SLOT, slot), "RULE_SLOT write got PSLVERR");
  for (unsigned w = 0; w + 1 < KA_RULE_WORDS; ++w)
    expect(!write(uint16_t(KA_REG_RULE_WORD(w)), words[w]), "RULE_WORD[%u] write got PSLVERR", w);
  const bool slverr = write(uint16_t(KA_REG_RULE_WORD(KA_RULE_WORDS - 1)), words[KA_RULE_WORDS - 1]);
  expect(!slverr, "RULE_WORD[13] of slot %u got PSLVERR", slot);
  if (!slverr) image_.rules[slot] = rule;
}

void Env::write_root(unsigned tree, const ka::Node &node) {
  const uint64_t word = node.word();
  expect(!write(uint16_t(KA_REG_ROOT_LO(tree)), KA_NODE_LO(word)), "ROOT%u_LO write got PSLVERR", tree);
  expect(!write(uint16_t(KA_REG_ROOT_HI(tree)), KA_NODE_HI(word)), "ROOT%u_HI write got PSLVERR", tree);
  image_.roots[tree] = word;
}

void Env::write_quota(unsigned q0, unsigned q1) {
  expect(!write(KA_REG_QUOTA, KA_QUOTA_WORD(q0, q1)), "QUOTA write got PSLVERR");
  image_.quota = {uint8_t(q0), uint8_t(q1)};
}

void Env::write_defaults(const ka::Defaults &defaults) {
  expect(!write(KA_REG_MISS_ACTION, defaults.miss), "MISS_ACTION write got PSLVERR");
  expect(!write(KA_REG_NON_IP_ACTION, defaults.non_ip), "NON_IP_ACTION write got PSLVERR");
  expect(!write(KA_REG_UNPARSED_ACTION, defaults.unparsed), "UNPARSED_ACTION write got PSLVERR");
  image_.defaults = defaults;
}

void Env::write_rows(const ka::build::Built &built) {
  for (const ka::build::RuleWrite &rule : built.rules) write_rule(rule.slot, rule.rule);
  for (const ka::build::NodeWrite &node : built.nodes) write_node(node.level, node.index, node.node);
}

unsigned Env::post_commit(const ka::Program &program, const std::optional<ka::Image> &image) {
  const unsigned handle = post(true, KA_REG_COMMIT, KA_COMMIT_GO);
  commits_posted_.push_back({handle, {program, image}});
  return handle;
}

void Env::commit(const ka::Program &program, const std::optional<ka::Image> &image) {
  const unsigned handle = post_commit(program, image);
  if (!wait_until([&] { return posted_done(handle); }, kApbTimeout, "a COMMIT"))
    throw Abort{"COMMIT did not complete"};
  expect(!posted(handle).slverr, "COMMIT got PSLVERR");
}

void Env::load(const ka::build::Built &built, const ka::Program &program) {
  if (!built.fits) throw Abort{"program does not fit: " + built.reason};
  write_rows(built);
  write_root(0, built.roots[0]);
  write_root(1, built.roots[1]);
  write_quota(built.quota[0], built.quota[1]);
  write_defaults(program.defaults);
  commit(program, image_);
}

void Env::wait_old_retired() {
  if (!wait_until([&] { return (read(KA_REG_STATUS) & KA_STATUS_OLD_LIVE) == 0; }, 2000, "OLD_LIVE to clear"))
    throw Abort{"OLD_LIVE stayed set"};
}

namespace {

constexpr unsigned kRowBits = 39;

// Public arrays of 2,048 rows of 39 bits in every scope below `scope`.
// Generate scopes are reached as internal scopes.
void find_memories(vpiHandle scope, std::set<std::string> &seen, std::vector<vpiHandle> &found) {
  for (PLI_INT32 kind : {vpiModule, vpiInternalScope}) {
    vpiHandle children = vpi_iterate(kind, scope);
    if (!children) continue;
    while (vpiHandle child = vpi_scan(children)) {
      const char *name = vpi_get_str(vpiFullName, child);
      if (!name || !seen.insert(name).second) continue;
      if (vpiHandle vars = vpi_iterate(vpiReg, child)) {
        while (vpiHandle var = vpi_scan(vars)) {
          if (vpi_get(vpiSize, var) != int(ka::kNodes)) continue;
          vpiHandle element = vpi_handle_by_index(var, 0);
          if (element && vpi_get(vpiSize, element) == int(kRowBits)) found.push_back(var);
        }
      }
      find_memories(child, seen, found);
    }
  }
}

uint64_t row_of(vpiHandle memory, unsigned index) {
  vpiHandle element = vpi_handle_by_index(memory, PLI_INT32(index));
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(element, &value);
  return (uint64_t(value.value.vector[0].aval) | uint64_t(value.value.vector[1].aval) << 32) &
         ((uint64_t(1) << kRowBits) - 1);
}

}  // namespace

void Env::backdoor_node(unsigned level, unsigned index, uint64_t word) {
  if (level_memories_.empty()) {
    std::vector<vpiHandle> candidates;
    std::set<std::string> seen;
    find_memories(nullptr, seen, candidates);
    if (candidates.empty()) throw Abort{"backdoor: no public 2,048 x 39 storage found in the RAM wrappers"};
    // A distinct leaf at the last index of each level, written over APB
    level_memories_.assign(ka::kLevels + 1, nullptr);
    std::vector<uint64_t> marks(ka::kLevels + 1);
    for (unsigned l = 1; l <= ka::kLevels; ++l) {
      ka::Node mark;
      mark.count = uint8_t(rng_() % 4);
      mark.slots = {uint16_t(rng_() & 0x7FF), uint16_t(rng_() & 0x7FF), uint16_t(l)};
      marks[l] = mark.word();
      write_node(l, ka::kNodes - 1, mark);
    }
    step(16);
    for (unsigned l = 1; l <= ka::kLevels; ++l) {
      for (vpiHandle memory : candidates) {
        if (row_of(memory, ka::kNodes - 1) != marks[l]) continue;
        if (level_memories_[l]) throw Abort{"backdoor: two memories hold the row of level " + std::to_string(l)};
        level_memories_[l] = memory;
      }
      if (!level_memories_[l])
        throw Abort{"backdoor: the row written to level " + std::to_string(l) + " is in no public storage"};
      note("backdoor: level %u is %s", l, vpi_get_str(vpiFullName, vpiHandle(level_memories_[l])));
    }
  }
  if (level < 1 || level > ka::kLevels || index >= ka::kNodes) throw Abort{"backdoor: no such node"};
  vpiHandle element = vpi_handle_by_index(vpiHandle(level_memories_[level]), PLI_INT32(index));
  s_vpi_vecval vector[2] = {{PLI_UINT32(word), 0}, {PLI_UINT32(word >> 32), 0}};
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vector;
  vpi_put_value(element, &value, nullptr, vpiNoDelay);
  if (row_of(vpiHandle(level_memories_[level]), index) != (word & ((uint64_t(1) << kRowBits) - 1)))
    throw Abort{"backdoor: the row did not take the written value"};
  image_.nodes[level][index] = int64_t(word);
}

// THE DRIVER'S BUS
class DriverBus : public KtAclBus {
 public:
  explicit DriverBus(Env &env) : env_(env) {}

  uint32_t read32(uint32_t offset) override {
    count();
    return env_.read(uint16_t(offset));
  }

  bool write32(uint32_t offset, uint32_t value) override {
    count();
    if (env_.trace_) std::printf("trace: cycle %llu driver writes 0x%03x = 0x%08x\n", (unsigned long long)env_.cycle_, offset, value);
    if (offset != KA_REG_COMMIT || !(value & KA_COMMIT_GO)) return env_.write(uint16_t(offset), value);
    const unsigned handle = env_.post_commit(env_.reference_);
    if (!env_.wait_until([&] { return env_.posted_done(handle); }, kApbTimeout, "the driver's COMMIT"))
      throw Abort{"the driver's COMMIT did not complete"};
    return env_.posted(handle).slverr;
  }

 private:
  void count() {
    if (env_.reset_after_ < 0 || env_.reset_after_-- > 0) return;
    if (env_.trace_) std::printf("trace: cycle %llu reset during a driver call\n", (unsigned long long)env_.cycle_);
    env_.reset();
    env_.reset_made_ = true;
  }

  Env &env_;
};

KtAclBus &Env::bus() {
  if (!bus_) bus_ = std::make_unique<DriverBus>(*this);
  return *bus_;
}

// DRAIN AND COUNTERS
void Env::drain(uint64_t timeout) {
  if (!wait_until([this] { return traffic_idle(); }, timeout, "the verdicts to drain"))
    throw Abort{"traffic did not drain: " + std::to_string(expected_.size()) + " verdicts outstanding"};
  step(kSettleCycles);
}

void Env::check_counters() {
  static const char *names[KA_COUNTERS] = {"VERDICTS",    "HITS",      "MISSES",       "NON_IP", "UNPARSED",
                                           "NODE_ERRORS", "IN_STALLS", "FORCED_SLOTS", "COMMITS"};
  if (!expect(traffic_idle() && apb_idle(), "counters read with traffic or APB accesses in flight")) return;
  step(kSettleCycles);
  const std::array<uint64_t, KA_COUNTERS> want = counter_events();
  for (unsigned i = 0; i < KA_COUNTERS; ++i) {
    const uint64_t value = read_counter(i);
    if (i == KA_CNT_FORCED_SLOTS) {
      // One forced slot at most for each rule row that waited
      expect(value <= rule_rows_, "FORCED_SLOTS %llu above the %llu rule rows written", (unsigned long long)value,
             (unsigned long long)rule_rows_);
      continue;
    }
    expect(value == want[i], "%s %llu, harness %llu", names[i], (unsigned long long)value,
           (unsigned long long)want[i]);
  }
}

std::array<uint64_t, KA_COUNTERS> Env::counter_events() const {
  std::array<uint64_t, KA_COUNTERS> events = counts_;
  events[KA_CNT_IN_STALLS] = stalls_;
  events[KA_CNT_COMMITS] = generations_.commits();
  return events;
}

// An event counts one edge after its own, and a read returns the count before
// the edge that ends its access phase. A read whose access phase is cycle c
// therefore returns the events up to the end of cycle c - 2.
void Env::check_counter_read(uint16_t addr, uint32_t value) {
  if (addr < KA_REG_COUNTER_LO(0) || addr >= KA_REG_COUNTER_LO(KA_COUNTERS) || (addr & 7) != 0) return;
  const unsigned index = (addr - KA_REG_COUNTER_LO(0)) / 8;
  if (index == KA_CNT_FORCED_SLOTS || counters_written_ || count_history_.size() < 2) return;
  const uint64_t want = count_history_[count_history_.size() - 2][index];
  ++bounded_reads_;
  if (value != uint32_t(want))
    error("counter %u read %u, the events up to two cycles before give %llu", index, value,
          (unsigned long long)want);
}

void Env::finish() {
  if (rst_n_) {
    std::printf("summary: %llu verdicts checked, %llu commits, %llu cycles, %llu counter reads bounded\n",
                (unsigned long long)verdicts_seen_, (unsigned long long)generations_.commits(),
                (unsigned long long)cycle_, (unsigned long long)bounded_reads_);
  }
}

// DRIVE
void Env::drive() {
  Vkt_acl_top &dut = *dut_;
  dut.rst_ni = rst_n_;

  pkt_ready_ = harness::ready_now(ready_pkt_, cycle_, rng_);
  avd_ready_ = harness::ready_now(ready_avd_, cycle_, rng_);
  dut.m_pkt_tready_i = pkt_ready_;
  dut.m_avd_tready_i = avd_ready_;

  // The source waits for the internal reset's release, so that IN_STALLS
  // counts only cycles that the harness counts too
  valid_ = rst_n_ && cycle_ > release_cycle_ + kResetRelease && source_.offer(cycle_, rng_, beat_);
  for (unsigned w = 0; w < 8; ++w) dut.s_pkt_tdata_i[w] = valid_ ? beat_.data[w] : uint32_t(rng_());
  dut.s_pkt_tkeep_i = valid_ ? beat_.keep : uint32_t(rng_());
  dut.s_pkt_tuser_i = valid_ ? beat_.user : uint8_t(rng_() & 3);
  dut.s_pkt_tlast_i = valid_ ? beat_.last : (rng_() & 1);
  dut.s_pkt_tvalid_i = valid_;

  // APB: a posted access starts with its setup phase in this cycle
  ApbPort &apb = *apb_;
  if (apb.state == ApbPort::State::idle && !apb.queue.empty() && rst_n_) {
    apb.op = apb.queue.front();
    apb.queue.pop_front();
    if (!apb.op.write && !apb.op.read_data_given) {
      apb.op.data = uint32_t(rng_());
      apb.op.strb = 0;
    }
    apb.op.prot = uint8_t(rng_() & 7);
    apb.op.start = cycle_;
    apb.state = ApbPort::State::setup;
  }
  const bool idle = apb.state == ApbPort::State::idle;
  dut.psel_i = !idle;
  dut.penable_i = apb.state == ApbPort::State::access;
  dut.paddr_i = idle ? uint16_t(rng_() & 0xFFF) : apb.op.addr;
  dut.pwrite_i = idle ? (rng_() & 1) : apb.op.write;
  dut.pwdata_i = idle ? uint32_t(rng_()) : apb.wdata(cycle_);
  dut.pstrb_i = idle ? (rng_() & 0xF) : apb.op.strb;
  dut.pprot_i = idle ? (rng_() & 7) : apb.op.prot;
}

// SAMPLE
bool Env::apb_sample() {
  Vkt_acl_top &dut = *dut_;
  ApbPort &apb = *apb_;
  if (apb.state == ApbPort::State::setup) {
    apb.state = ApbPort::State::access;
    return false;
  }
  if (apb.state != ApbPort::State::access || !dut.pready_o) return false;
  ApbResult result;
  result.data = dut.prdata_o;
  result.slverr = dut.pslverr_o;
  result.start = apb.op.start;
  result.cycle = cycle_;
  result.done = true;
  apb.results[apb.op.handle] = result;
  apb.state = ApbPort::State::idle;
  const ApbPort::Op &op = apb.op;
  if (!op.write && !result.slverr) check_counter_read(op.addr, result.data);
  if (op.write && !result.slverr && op.addr >= KA_REG_COUNTER_LO(0) && op.addr < KA_MAP_END) counters_written_ = true;
  if (!op.write || result.slverr) return true;

  // Effects that the harness tracks
  const uint64_t wait = cycle_ - op.start;
  if (op.addr == KA_REG_COMMIT && (op.data & KA_COMMIT_GO)) {
    figures_.commit_wait_max = std::max(figures_.commit_wait_max, wait);
    auto posted = std::find_if(commits_posted_.begin(), commits_posted_.end(),
                               [&](const auto &entry) { return entry.first == op.handle; });
    if (posted == commits_posted_.end()) {
      error("COMMIT written without a reference program");
    } else {
      generations_.commit(posted->second.first, posted->second.second);
      if (trace_) {
        std::printf("trace: cycle %llu commit of generation %u\n", (unsigned long long)cycle_, generations_.current());
        for (const ka::Rule &rule : posted->second.first.rules) std::printf("  %s\n", ka::rule_text(rule).c_str());
      }
      commits_posted_.erase(posted);
    }
  }
  if (op.addr == KA_REG_NODE_HI || op.addr == KA_REG_RULE_WORD(KA_RULE_WORDS - 1))
    figures_.last_word_wait_max = std::max(figures_.last_word_wait_max, wait);
  rule_rows_ += op.addr == KA_REG_RULE_WORD(KA_RULE_WORDS - 1);
  if (op.addr == KA_REG_CTRL) port_mode_ = op.data & KA_CTRL_PORT_MODE_MASK;
  return true;
}

void Env::check_verdict(uint64_t word) {
  const ka::Verdict seen = ka::Verdict::unpack(word);
  verdict_log_.push_back(seen);
  if (expected_.empty()) {
    error("verdict %s (0x%016llx) without an accepted frame", seen.text().c_str(), (unsigned long long)word);
    return;
  }
  Expected want = expected_.front();
  if (want.complete) {
    expected_.pop_front();
  } else {
    // Verdict ahead of the last beat: the key from the bytes so far, checked
    // again against the whole frame at its last beat
    want.key = ka::frame_key(frame_bytes_, frame_fault_, frame_user_, frame_port_mode_);
    expected_.front().key = want.key;
    expected_.front().checked = true;
  }
  uint64_t serial = 0;
  const std::optional<ka::Verdict> model = generations_.expect(want.key, seen.generation, want.earliest, &serial);
  if (!model) {
    error("packet %llu (%s): verdict %s carries generation %u, committed from serial %llu to %llu are allowed",
          (unsigned long long)want.index, want.key.text().c_str(), seen.text().c_str(), seen.generation,
          (unsigned long long)want.earliest, (unsigned long long)generations_.commits());
  } else {
    if (model->pack() != word)
      error("packet %llu (%s): verdict %s (0x%016llx), model %s (0x%016llx)", (unsigned long long)want.index,
            want.key.text().c_str(), seen.text().c_str(), (unsigned long long)word, model->text().c_str(),
            (unsigned long long)model->pack());
    // A harness-built tree is checked against its list as well, so that a
    // fault of the builder shows apart from one of the design
    if (generations_.walks(serial) && !generations_.program(serial).rules.empty()) {
      ka::Verdict linear = ka::lookup(generations_.program(serial), want.key);
      linear.generation = model->generation;
      linear.unprogrammed = model->unprogrammed;
      linear.node_error = model->node_error;
      if (linear != *model && !model->node_error)
        error("stimulus: packet %llu (%s): the tree gives %s, its list %s", (unsigned long long)want.index,
              want.key.text().c_str(), model->text().c_str(), linear.text().c_str());
    }
    if (last_generation_ >= 0 && serial < uint64_t(last_generation_))
      error("packet %llu: generation of serial %llu after one of serial %d", (unsigned long long)want.index,
            (unsigned long long)serial, last_generation_);
    last_generation_ = int(serial);
  }
  figures_.latency_max = std::max(figures_.latency_max, cycle_ - want.first_cycle);
  ++figures_.latency_count;

  // Counter events of a sent verdict
  ++counts_[KA_CNT_VERDICTS];
  counts_[KA_CNT_HITS] += seen.outcome == ka::Outcome::hit;
  counts_[KA_CNT_MISSES] += seen.outcome == ka::Outcome::miss;
  counts_[KA_CNT_NON_IP] += seen.outcome == ka::Outcome::non_ip;
  counts_[KA_CNT_UNPARSED] += seen.outcome == ka::Outcome::unparsed;
  counts_[KA_CNT_NODE_ERRORS] += seen.node_error;
  ++verdicts_seen_;
}

void Env::sample() {
  Vkt_acl_top &dut = *dut_;

  // Outputs held low in reset
  if (!rst_n_) {
    if (cycle_ > 0 && (dut.s_pkt_tready_o || dut.m_pkt_tvalid_o || dut.m_avd_tvalid_o || dut.pready_o))
      error("a ready, valid or PREADY is high in reset");
    return;
  }
  const bool released = cycle_ >= release_cycle_ + kResetRelease;
  if (!released && (dut.s_pkt_tready_o || dut.m_pkt_tvalid_o || dut.m_avd_tvalid_o || dut.pready_o))
    error("a ready, valid or PREADY is high before the internal reset is released");

  // s_pkt
  const bool ready = dut.s_pkt_tready_o;
  if (valid_ && !ready && released) {
    ++stalls_;
    ++figures_.in_stalls;
    figures_.mid_frame_stalls += in_frame_;
  }
  if (valid_ && ready) {
    if (!in_frame_) {
      in_frame_ = true;
      frame_user_ = beat_.user;
      frame_bytes_.clear();
      frame_beats_ = 0;
      frame_fault_ = -1;
      frame_port_mode_ = port_mode_;
      Expected want;
      want.earliest = generations_.commits();
      want.first_cycle = cycle_;
      want.index = accepted_++;
      expected_.push_back(want);
      ++figures_.packets;
      if (!figures_.first_accept) figures_.first_accept = cycle_;
      figures_.last_accept = cycle_;
    }
    const bool legal = beat_.last ? beat_.keep != 0 && (beat_.keep & (beat_.keep + 1)) == 0 : beat_.keep == 0xFFFFFFFFu;
    if (!legal && frame_fault_ < 0) {
      frame_fault_ = int(frame_beats_);
      fault_keep_ = beat_.keep;
    }
    ++frame_beats_;
    const unsigned lanes = beat_.last ? kept_lanes(beat_.keep) : 32;
    for (unsigned lane = 0; lane < lanes; ++lane)
      frame_bytes_.push_back(uint8_t(beat_.data[lane / 4] >> (8 * (lane % 4))));
    if (beat_.last) {
      Expected &want = expected_.back();
      const ka::Key key = ka::frame_key(frame_bytes_, frame_fault_, frame_user_, frame_port_mode_);
      if (trace_) {
        std::printf("trace: cycle %llu packet %llu: %zu bytes, fault on beat %d (keep 0x%08x), key %s\n  ",
                    (unsigned long long)cycle_, (unsigned long long)want.index, frame_bytes_.size(), frame_fault_,
                    frame_fault_ >= 0 ? fault_keep_ : 0u, key.text().c_str());
        for (size_t i = 0; i < frame_bytes_.size() && i < 128; ++i) std::printf("%02x", frame_bytes_[i]);
        std::printf("\n");
      }
      if (want.checked) {
        if (!(key == want.key))
          error("packet %llu: verdict left before its key's bytes, keyed as %s, the whole frame keys as %s",
                (unsigned long long)want.index, want.key.text().c_str(), key.text().c_str());
        expected_.pop_back();
      } else {
        want.key = key;
        want.complete = true;
      }
      in_frame_ = false;
    }
    pkt_expected_.push_back(beat_);
    source_.accepted();
  }

  // m_avd
  if (dut.m_avd_tvalid_o && avd_ready_) check_verdict(dut.m_avd_tdata_o);

  // m_pkt
  if (dut.m_pkt_tvalid_o && pkt_ready_) {
    Source::Beat beat;
    for (unsigned w = 0; w < 8; ++w) beat.data[w] = dut.m_pkt_tdata_o[w];
    beat.keep = dut.m_pkt_tkeep_o;
    beat.user = dut.m_pkt_tuser_o;
    beat.last = dut.m_pkt_tlast_o;
    if (pkt_expected_.empty()) {
      error("m_pkt beat without an accepted s_pkt beat");
    } else {
      const Source::Beat &want = pkt_expected_.front();
      if (beat.data != want.data || beat.keep != want.keep || beat.user != want.user || beat.last != want.last)
        error("m_pkt beat differs from the s_pkt beat (keep 0x%08x/0x%08x last %d/%d)", beat.keep, want.keep,
              beat.last, want.last);
      pkt_expected_.pop_front();
    }
  }

  apb_sample();
  check_stable();
  count_history_.push_back(counter_events());
  if (count_history_.size() > 8) count_history_.pop_front();
}

// s_pkt_tready_o must not follow s_pkt_tvalid_i
void Env::check_ready_independent() {
  Vkt_acl_top &dut = *dut_;
  const bool ready = dut.s_pkt_tready_o;
  dut.s_pkt_tvalid_i = !dut.s_pkt_tvalid_i;
  dut.eval();
  const bool flipped = dut.s_pkt_tready_o;
  dut.s_pkt_tvalid_i = !dut.s_pkt_tvalid_i;
  dut.eval();
  if (flipped != ready) error("s_pkt_tready_o depends on s_pkt_tvalid_i");
}

// AXI4-Stream rules on the outputs
void Env::check_stable() {
  Vkt_acl_top &dut = *dut_;
  std::array<uint32_t, 11> pkt{};
  for (unsigned w = 0; w < 8; ++w) pkt[w] = dut.m_pkt_tdata_o[w];
  pkt[8] = dut.m_pkt_tkeep_o;
  pkt[9] = dut.m_pkt_tuser_o;
  pkt[10] = dut.m_pkt_tlast_o;
  const uint64_t avd = dut.m_avd_tdata_o;
  if (last_pkt_valid_ && (!dut.m_pkt_tvalid_o || pkt != last_pkt_))
    error("m_pkt valid fell or its payload changed before the transfer");
  if (last_avd_valid_ && (!dut.m_avd_tvalid_o || avd != last_avd_))
    error("m_avd valid fell or its payload changed before the transfer");
  last_pkt_valid_ = dut.m_pkt_tvalid_o && !pkt_ready_;
  last_avd_valid_ = dut.m_avd_tvalid_o && !avd_ready_;
  last_pkt_ = pkt;
  last_avd_ = avd;
}

}  // namespace ka_tb
