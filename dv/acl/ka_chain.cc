#include <algorithm>
#include <cstdio>
#include <deque>
#include <optional>

#include "Vkp_tb_chain.h"
#include "ka_frames.h"
#include "ka_model.h"
#include "ka_rulegen.h"
#include "kp_util.h"
#include "kt_acl_driver.h"
#include "kt_acl_regs.h"

namespace ka_chain {
std::string pcap_dir;
}

namespace kp_tb {

namespace {

constexpr unsigned kAclResetRelease = 2;  // cycles from rst_ni high to the ACL's internal release
constexpr uint64_t kApbTimeout = 4000;

struct Beat {
  std::array<uint32_t, 8> data{};
  uint32_t keep = 0;
  uint8_t user = 0;
  bool last = false;
  bool operator==(const Beat &other) const {
    return data == other.data && keep == other.keep && user == other.user && last == other.last;
  }
};

// The ACL behind the engine: its APB port, sinks and checks, run from the
// engine harness's clock
class AclSide {
 public:
  explicit AclSide(Env &env) : env_(env) {
    env_.set_port_hooks([this](Vkp_tb_chain &dut) { drive(dut); }, [this](Vkp_tb_chain &dut) { sample(dut); });
  }
  ~AclSide() { env_.set_port_hooks({}, {}); }
  AclSide(const AclSide &) = delete;
  AclSide &operator=(const AclSide &) = delete;

  void ready_pkt(const Ready &ready) { ready_pkt_ = ready; }
  void ready_avd(const Ready &ready) { ready_avd_ = ready; }
  // Program that the next COMMIT makes live
  void set_reference(const ka::Program &program) { reference_ = program; }

  uint32_t read(uint16_t addr) {
    const Result &result = access(false, addr, 0);
    return result.data;
  }
  bool write(uint16_t addr, uint32_t data) { return access(true, addr, data).slverr; }
  uint64_t read_counter(unsigned counter) {
    const uint32_t low = read(uint16_t(KA_REG_COUNTER_LO(counter)));
    const uint32_t high = read(uint16_t(KA_REG_COUNTER_HI(counter)));
    return uint64_t(high) << 32 | low;
  }

  bool idle() const { return expected_.empty() && sent_beats_.empty() && !in_frame_; }
  uint64_t verdicts() const { return verdicts_; }
  uint64_t commits() const { return generations_.commits(); }
  const std::array<uint64_t, KA_COUNTERS> &counts() const { return counts_; }

 private:
  struct Expected {
    ka::Key key;
    bool complete = false;
    bool checked = false;
    uint64_t earliest = 0;
    uint64_t index = 0;
  };
  struct Result {
    uint32_t data = 0;
    bool slverr = false;
  };
  enum class Phase { idle, setup, access };

  const Result &access(bool write, uint16_t addr, uint32_t data) {
    if (phase_ != Phase::idle) throw Abort{"ACL APB access while another is in flight"};
    op_write_ = write;
    op_addr_ = addr;
    op_data_ = data;
    op_commit_ = write && addr == KA_REG_COMMIT && (data & KA_COMMIT_GO);
    op_program_ = reference_;
    op_pending_ = true;
    op_done_ = false;
    if (!env_.wait_until([this] { return op_done_; }, kApbTimeout, "an ACL APB access"))
      throw Abort{"ACL APB access did not complete"};
    return result_;
  }

  void restart() {
    expected_.clear();
    sent_beats_.clear();
    in_frame_ = false;
    last_pkt_valid_ = false;
    last_avd_valid_ = false;
    if (phase_ != Phase::idle || op_pending_) {
      result_ = {0, true};
      op_done_ = true;
    }
    phase_ = Phase::idle;
    op_pending_ = false;
  }

  void drive(Vkp_tb_chain &dut) {
    std::mt19937_64 &rng = env_.rng();
    const bool running = dut.rst_ni;
    if (!running) {
      if (was_running_) restart();
    } else if (!was_running_) {
      release_cycle_ = env_.cycle();
      generations_.reset({});
      counts_ = {};
      last_serial_ = -1;
    }
    was_running_ = running;

    pkt_ready_ = harness::ready_now(ready_pkt_, env_.cycle(), rng);
    avd_ready_ = harness::ready_now(ready_avd_, env_.cycle(), rng);
    dut.a_pkt_tready_i = pkt_ready_;
    dut.a_avd_tready_i = avd_ready_;

    if (phase_ == Phase::idle && op_pending_ && running) {
      op_pending_ = false;
      if (!op_write_) op_data_ = uint32_t(rng());
      op_prot_ = uint8_t(rng() & 7);
      phase_ = Phase::setup;
    }
    const bool busy = phase_ != Phase::idle;
    dut.a_psel_i = busy;
    dut.a_penable_i = phase_ == Phase::access;
    dut.a_paddr_i = busy ? op_addr_ : uint16_t(rng() & 0xFFF);
    dut.a_pwrite_i = busy ? op_write_ : (rng() & 1);
    const bool read_access = !op_write_ && phase_ == Phase::access;
    if (!busy)
      dut.a_pwdata_i = uint32_t(rng());
    else
      dut.a_pwdata_i = read_access ? harness::read_pwdata(op_data_, env_.cycle()) : op_data_;
    dut.a_pstrb_i = busy ? (op_write_ ? 0xF : 0) : (rng() & 0xF);
    dut.a_pprot_i = busy ? op_prot_ : (rng() & 7);
  }

  void sample(Vkp_tb_chain &dut) {
    if (!dut.rst_ni) {
      if (env_.cycle() > 0 && (dut.a_pkt_tvalid_o || dut.a_avd_tvalid_o || dut.a_pready_o))
        env_.error("an ACL valid or PREADY is high in reset");
      return;
    }
    if (env_.cycle() < release_cycle_ + kAclResetRelease && (dut.a_pkt_tvalid_o || dut.a_avd_tvalid_o || dut.a_pready_o))
      env_.error("an ACL valid or PREADY is high before its internal reset is released");

    // Frames at kt_top's input, for the ACL's m_pkt
    if (dut.rx_tvalid_i && dut.rx_tready_o) {
      Beat beat;
      for (unsigned w = 0; w < 8; ++w) beat.data[w] = dut.rx_tdata_i[w];
      beat.keep = dut.rx_tkeep_i;
      beat.user = dut.rx_tuser_i;
      beat.last = dut.rx_tlast_i;
      sent_beats_.push_back(beat);
    }

    // ACL s_pkt, shown by the wrapper only in transfer cycles
    if (dut.m_pkt_tvalid_o) take_beat(dut);
    if (dut.a_avd_tvalid_o && avd_ready_) check_verdict(dut.a_avd_tdata_o);

    // ACL m_pkt
    if (dut.a_pkt_tvalid_o && pkt_ready_) {
      Beat beat;
      for (unsigned w = 0; w < 8; ++w) beat.data[w] = dut.a_pkt_tdata_o[w];
      beat.keep = dut.a_pkt_tkeep_o;
      beat.user = dut.a_pkt_tuser_o;
      beat.last = dut.a_pkt_tlast_o;
      if (sent_beats_.empty()) {
        env_.error("ACL m_pkt beat without a beat sent to kt_top");
      } else {
        if (!(beat == sent_beats_.front()))
          env_.error("ACL m_pkt beat %llu differs from the beat sent to kt_top (keep 0x%08x/0x%08x last %d/%d)",
                     (unsigned long long)pkt_beats_, beat.keep, sent_beats_.front().keep, beat.last,
                     sent_beats_.front().last);
        sent_beats_.pop_front();
      }
      ++pkt_beats_;
    }

    apb_sample(dut);
    check_stable(dut);
  }

  void take_beat(Vkp_tb_chain &dut) {
    if (!in_frame_) {
      in_frame_ = true;
      frame_user_ = dut.m_pkt_tuser_o;
      frame_bytes_.clear();
      frame_beats_ = 0;
      frame_fault_ = -1;
      Expected want;
      want.earliest = generations_.commits();
      want.index = accepted_++;
      expected_.push_back(want);
    }
    const uint32_t keep = dut.m_pkt_tkeep_o;
    const bool last = dut.m_pkt_tlast_o;
    const bool legal = last ? keep != 0 && (keep & (keep + 1)) == 0 : keep == 0xFFFFFFFFu;
    if (!legal && frame_fault_ < 0) frame_fault_ = int(frame_beats_);
    ++frame_beats_;
    unsigned lanes = 32;
    if (last) {
      lanes = 0;
      while (lanes < 32 && ((keep >> lanes) & 1)) ++lanes;
    }
    for (unsigned lane = 0; lane < lanes; ++lane)
      frame_bytes_.push_back(uint8_t(dut.m_pkt_tdata_o[lane / 4] >> (8 * (lane % 4))));
    if (!last) return;

    Expected &want = expected_.back();
    const ka::Key key = ka::frame_key(frame_bytes_, frame_fault_, frame_user_, false);
    if (want.checked) {
      if (!(key == want.key))
        env_.error("ACL packet %llu: verdict left before its key's bytes, keyed as %s, the whole frame keys as %s",
                   (unsigned long long)want.index, want.key.text().c_str(), key.text().c_str());
      expected_.pop_back();
    } else {
      want.key = key;
      want.complete = true;
    }
    in_frame_ = false;
  }

  void check_verdict(uint64_t word) {
    const ka::Verdict seen = ka::Verdict::unpack(word);
    if (expected_.empty()) {
      env_.error("ACL verdict %s without an accepted frame", seen.text().c_str());
      return;
    }
    Expected want = expected_.front();
    if (want.complete) {
      expected_.pop_front();
    } else {
      want.key = ka::frame_key(frame_bytes_, frame_fault_, frame_user_, false);
      expected_.front().key = want.key;
      expected_.front().checked = true;
    }
    uint64_t serial = 0;
    const std::optional<ka::Verdict> model = generations_.expect(want.key, seen.generation, want.earliest, &serial);
    if (!model) {
      env_.error("ACL packet %llu (%s): verdict %s carries generation %u, committed from serial %llu to %llu are allowed",
                 (unsigned long long)want.index, want.key.text().c_str(), seen.text().c_str(), seen.generation,
                 (unsigned long long)want.earliest, (unsigned long long)generations_.commits());
    } else {
      if (model->pack() != word)
        env_.error("ACL packet %llu (%s): verdict %s, model %s", (unsigned long long)want.index,
                   want.key.text().c_str(), seen.text().c_str(), model->text().c_str());
      if (last_serial_ >= 0 && int64_t(serial) < last_serial_)
        env_.error("ACL packet %llu: generation of serial %llu after one of serial %lld", (unsigned long long)want.index,
                   (unsigned long long)serial, (long long)last_serial_);
      last_serial_ = int64_t(serial);
    }
    ++counts_[KA_CNT_VERDICTS];
    counts_[KA_CNT_HITS] += seen.outcome == ka::Outcome::hit;
    counts_[KA_CNT_MISSES] += seen.outcome == ka::Outcome::miss;
    counts_[KA_CNT_NON_IP] += seen.outcome == ka::Outcome::non_ip;
    counts_[KA_CNT_UNPARSED] += seen.outcome == ka::Outcome::unparsed;
    counts_[KA_CNT_NODE_ERRORS] += seen.node_error;
    ++verdicts_;
  }

  void apb_sample(Vkp_tb_chain &dut) {
    if (phase_ == Phase::setup) {
      phase_ = Phase::access;
      return;
    }
    if (phase_ != Phase::access || !dut.a_pready_o) return;
    result_ = {uint32_t(dut.a_prdata_o), bool(dut.a_pslverr_o)};
    phase_ = Phase::idle;
    op_done_ = true;
    if (op_commit_ && !result_.slverr) generations_.commit(op_program_);
  }

  void check_stable(Vkp_tb_chain &dut) {
    std::array<uint32_t, 11> pkt{};
    for (unsigned w = 0; w < 8; ++w) pkt[w] = dut.a_pkt_tdata_o[w];
    pkt[8] = dut.a_pkt_tkeep_o;
    pkt[9] = dut.a_pkt_tuser_o;
    pkt[10] = dut.a_pkt_tlast_o;
    const uint64_t avd = dut.a_avd_tdata_o;
    if (last_pkt_valid_ && (!dut.a_pkt_tvalid_o || pkt != last_pkt_))
      env_.error("ACL m_pkt valid fell or its payload changed before the transfer");
    if (last_avd_valid_ && (!dut.a_avd_tvalid_o || avd != last_avd_))
      env_.error("ACL m_avd valid fell or its payload changed before the transfer");
    last_pkt_valid_ = dut.a_pkt_tvalid_o && !pkt_ready_;
    last_avd_valid_ = dut.a_avd_tvalid_o && !avd_ready_;
    last_pkt_ = pkt;
    last_avd_ = avd;
  }

  Env &env_;
  ka::Generations generations_;
  ka::Program reference_;
  bool was_running_ = false;
  uint64_t release_cycle_ = 0;
  int64_t last_serial_ = -1;

  // apb
  Phase phase_ = Phase::idle;
  bool op_pending_ = false;
  bool op_done_ = false;
  bool op_write_ = false;
  bool op_commit_ = false;
  uint16_t op_addr_ = 0;
  uint32_t op_data_ = 0;
  uint8_t op_prot_ = 0;
  ka::Program op_program_;
  Result result_;

  // traffic
  std::deque<Beat> sent_beats_;
  std::deque<Expected> expected_;
  std::vector<uint8_t> frame_bytes_;
  bool in_frame_ = false;
  uint8_t frame_user_ = 0;
  unsigned frame_beats_ = 0;
  int frame_fault_ = -1;
  uint64_t accepted_ = 0;
  uint64_t verdicts_ = 0;
  uint64_t pkt_beats_ = 0;
  std::array<uint64_t, KA_COUNTERS> counts_{};

  // sinks
  Ready ready_pkt_;
  Ready ready_avd_;
  bool pkt_ready_ = true;
  bool avd_ready_ = true;
  bool last_pkt_valid_ = false;
  bool last_avd_valid_ = false;
  std::array<uint32_t, 11> last_pkt_{};
  uint64_t last_avd_ = 0;
};

class AclBus : public KtAclBus {
 public:
  explicit AclBus(AclSide &acl) : acl_(acl) {}
  uint32_t read32(uint32_t offset) override { return acl_.read(uint16_t(offset)); }
  bool write32(uint32_t offset, uint32_t value) override { return acl_.write(uint16_t(offset), value); }

 private:
  AclSide &acl_;
};

// The list the test expects the driver to hold, kept apart from the driver
class Reference {
 public:
  Reference(AclSide &acl, KtAclDriver &driver) : acl_(acl), driver_(driver) {}

  bool load(const ka::RuleList &rules, const ka::Defaults &defaults) {
    ka::Program next;
    next.rules = rules;
    next.defaults = defaults;
    acl_.set_reference(next);
    return run(next, driver_.load(rules, KtAclDefaults{defaults.miss, defaults.non_ip, defaults.unparsed}));
  }
  bool insert(size_t position, const ka::Rule &rule) {
    ka::Program next = program_;
    next.rules.insert(next.rules.begin() + long(position), rule);
    acl_.set_reference(next);
    return run(next, driver_.insert(position, rule));
  }
  bool erase(size_t position) {
    ka::Program next = program_;
    next.rules.erase(next.rules.begin() + long(position));
    acl_.set_reference(next);
    return run(next, driver_.erase(position));
  }

  const ka::Program &program() const { return program_; }

 private:
  bool run(const ka::Program &next, const KtAclResult &result) {
    if (!result.ok) return false;
    program_ = next;
    return true;
  }

  AclSide &acl_;
  KtAclDriver &driver_;
  ka::Program program_;
};

std::vector<Frame> acl_traces(Env &env) {
  if (ka_chain::pcap_dir.empty()) throw Abort{"no --pcap-dir given for the ACL's traces"};
  std::vector<Frame> frames;
  for (const char *name : {"acl_vlan", "acl_ext", "acl_frag", "acl_no_l4", "acl_unparsed", "acl_cut", "acl_edges",
                           "acl_model_cases"}) {
    std::vector<Frame> trace;
    try {
      trace = tb::read_pcap(ka_chain::pcap_dir + "/" + name + ".pcap");
    } catch (const std::exception &error) {
      throw Abort{std::string("trace ") + name + ": " + error.what()};
    }
    env.note("trace %s: %zu frames", name, trace.size());
    frames.insert(frames.end(), trace.begin(), trace.end());
  }
  return frames;
}

Frame frame_of(const ka::frames::Spec &spec) {
  Frame frame;
  frame.bytes = ka::frames::build(spec);
  frame.port = spec.port;
  frame.label = spec.label;
  return frame;
}

// Every frame of the traces, the model's parser cases, frames at the rules'
// prefix edges and range ends, and random IPv4 and IPv6 frames
std::vector<Frame> chain_frames(Env &env, const ka::RuleList &rules, size_t generated) {
  std::mt19937_64 &rng = env.rng();
  std::vector<Frame> frames = acl_traces(env);
  for (const ka::frames::Spec &spec : ka::frames::parser_cases(rng)) frames.push_back(frame_of(spec));
  for (const ka::Key &key : ka::frames::edge_keys(rules, rng, generated / 2))
    frames.push_back(frame_of(ka::frames::spec_for_key(key, rng)));
  for (size_t i = 0; i < generated / 2; ++i) {
    ka::frames::Spec spec;
    if (i % 2) {
      spec.saddr = ka::Address::ipv4(uint32_t(rng()));
      spec.daddr = ka::Address::ipv4(uint32_t(rng()));
    } else {
      spec.ipv6 = true;
      spec.saddr = ka::Address(rng(), rng());
      spec.daddr = ka::Address(rng(), rng());
    }
    spec.sport = uint16_t(rng());
    spec.dport = uint16_t(rng());
    spec.payload = unsigned(rng() % 200);
    spec.port = uint8_t(rng() & 3);
    frames.push_back(frame_of(spec));
  }
  env.note("%zu frames", frames.size());
  std::shuffle(frames.begin(), frames.end(), rng);
  return frames;
}

void chain(Env &env, bool backpressure) {
  env.set_watchdog(6000000);
  std::mt19937_64 &rng = env.rng();
  AclSide acl(env);
  AclBus bus(acl);
  KtAclDriver driver(bus);
  Reference reference(acl, driver);

  // kt_top's port tree, the engine's policers on every class, the ACL by its driver
  setup(env, true);
  for (unsigned p = 0; p < kp::kProfiles; ++p)
    env.set_profile(p, kp::byte_time(20000 + uint32_t(rng() % 45000), 4 + rng() % 14), uint32_t(rng() % 30000));
  for (unsigned c = 0; c < kp::kClasses; ++c) env.write(uint16_t(kp::kRegClass + 4 * c), uint32_t(rng()) & 0xFFF);
  const ka::Defaults defaults{uint8_t(rng()), uint8_t(rng()), uint8_t(rng())};
  bool loaded = false;
  for (unsigned count = 256; count >= 16 && !loaded; count /= 2)
    for (ka::gen::Kind kind : {ka::gen::Kind::acl_like, ka::gen::Kind::ipv6_heavy, ka::gen::Kind::firewall_like})
      if (!loaded) loaded = reference.load(ka::gen::generate(kind, count, rng()), defaults);
  if (!loaded) throw Abort{"the driver refused every list tried"};
  env.note("driver took %zu rules", reference.program().rules.size());

  // Line rate into kt_top, with the engine's m_pkt ready left to the ACL
  env.set_time_rate(1e9 / 480e6);
  env.source().set_pacing(Pacing::line_rate, 0, env.cycle());
  env.ready_pkt(Ready::always());
  if (backpressure) {
    env.ready_pvd(Ready::random(0.7));
    env.ready_exp(Ready::random(0.5));
    acl.ready_pkt(Ready::random(0.7));
    acl.ready_avd(Ready::random(0.6));
  }
  const std::vector<Frame> frames = chain_frames(env, reference.program().rules, 2400);
  env.send(frames);

  // Rule updates and commits while the frames flow
  unsigned updates = 0;
  uint16_t next_id = 6000;
  for (unsigned op = 0; op < 6; ++op) {
    env.step(800 + rng() % 1600);
    const size_t size = reference.program().rules.size();
    bool taken = false;
    if (op % 3 == 2 && size > 8) {
      taken = reference.erase(rng() % size);
    } else {
      ka::Rule rule = ka::gen::generate(op % 2 ? ka::gen::Kind::ipv6_heavy : ka::gen::Kind::acl_like, 1, rng())[0];
      rule.rule_id = next_id++;
      taken = reference.insert(rng() % (size + 1), rule);
    }
    updates += taken;
    env.note("update %u %s, %zu rules, %llu ACL verdicts so far", op, taken ? "committed" : "refused",
             reference.program().rules.size(), (unsigned long long)acl.verdicts());
    driver.reclaim(4);
  }
  env.expect(updates >= 3, "only %u of 6 driver updates taken", updates);

  env.drain(2000000);
  if (!env.wait_until([&] { return acl.idle(); }, 200000, "the ACL's verdicts to drain"))
    throw Abort{"the ACL did not drain"};
  env.ready_pvd(Ready::always());
  env.ready_exp(Ready::always());
  acl.ready_pkt(Ready::always());
  acl.ready_avd(Ready::always());
  finish_checks(env);

  // ACL counters against the verdicts seen
  static const char *names[] = {"VERDICTS", "HITS", "MISSES", "NON_IP", "UNPARSED", "NODE_ERRORS"};
  for (unsigned i = KA_CNT_VERDICTS; i <= KA_CNT_NODE_ERRORS; ++i) {
    const uint64_t value = acl.read_counter(i);
    env.expect(value == acl.counts()[i], "ACL %s %llu, harness %llu", names[i], (unsigned long long)value,
               (unsigned long long)acl.counts()[i]);
  }
  const uint64_t commits = acl.read_counter(KA_CNT_COMMITS);
  env.expect(commits == acl.commits(), "ACL COMMITS %llu, harness %llu", (unsigned long long)commits,
             (unsigned long long)acl.commits());

  env.expect(acl.verdicts() == frames.size(), "%llu ACL verdicts for %zu frames", (unsigned long long)acl.verdicts(),
             frames.size());
  env.expect(env.pvd_seen() == frames.size(), "%llu extended verdicts for %zu frames",
             (unsigned long long)env.pvd_seen(), frames.size());
  std::printf("summary: %s: %zu frames, %llu extended verdicts, %llu ACL verdicts, %llu ACL commits, %u updates\n",
              backpressure ? "acl_chain_backpressure" : "acl_chain", frames.size(), (unsigned long long)env.pvd_seen(),
              (unsigned long long)acl.verdicts(), (unsigned long long)acl.commits(), updates);
}

}  // namespace

KP_TEST(acl, acl_chain) { chain(env, false); }
KP_TEST(acl, acl_chain_backpressure) { chain(env, true); }

}  // namespace kp_tb
