#include "ka_util.h"
#include "kt_acl_regs.h"

namespace ka_tb {

namespace {

constexpr unsigned kFullSize = 1024;

KtAclDefaults driver_defaults(const ka::Defaults &defaults) {
  return KtAclDefaults{defaults.miss, defaults.non_ip, defaults.unparsed};
}

// The list the harness expects the driver to hold, kept apart from the driver
class Expected {
 public:
  Expected(Env &env, KtAclDriver &driver) : env_(env), driver_(driver) {}

  void load(const ka::RuleList &rules, const ka::Defaults &defaults) {
    const ka::Program next = program_of(rules, defaults);
    env_.set_reference(next);
    run(next, driver_.load(rules, driver_defaults(defaults)), "load");
  }
  void insert(size_t position, const ka::Rule &rule) {
    ka::Program next = program_;
    next.rules.insert(next.rules.begin() + long(position), rule);
    env_.set_reference(next);
    run(next, driver_.insert(position, rule), "insert");
  }
  void erase(size_t position) {
    ka::Program next = program_;
    next.rules.erase(next.rules.begin() + long(position));
    env_.set_reference(next);
    run(next, driver_.erase(position), "erase");
  }
  void set_defaults(const ka::Defaults &defaults) {
    ka::Program next = program_;
    next.defaults = defaults;
    env_.set_reference(next);
    run(next, driver_.set_defaults(driver_defaults(defaults)), "set_defaults");
  }
  void rebuild() {
    env_.set_reference(program_);
    run(program_, driver_.rebuild(), "rebuild");
  }
  void recover() {
    env_.set_reference(program_);
    run(program_, driver_.recover(), "recover");
  }

  const ka::Program &program() const { return program_; }
  unsigned refused() const { return refused_; }

 private:
  // Every COMMIT the driver writes within a call takes `next` as its program
  void run(const ka::Program &next, const KtAclResult &result, const char *what) {
    if (!result.ok) {
      ++refused_;
      env_.note("driver %s refused: %s", what, result.reason.c_str());
      return;
    }
    program_ = next;
  }

  Env &env_;
  KtAclDriver &driver_;
  ka::Program program_;
  unsigned refused_ = 0;
};

// Loads a generated list of the kinds given, trying another seed or kind and
// then a quarter of the size where the driver refuses one. Returns the
// number of rules loaded.
size_t load_list(Env &env, Expected &expected, std::mt19937_64 &rng, const std::vector<ka::gen::Kind> &kinds,
                 unsigned size, const ka::Defaults &defaults) {
  for (unsigned count = size; count >= 16; count /= 4) {
    for (unsigned attempt = 0; attempt < kinds.size() + 1; ++attempt) {
      const ka::gen::Kind kind = kinds[attempt % kinds.size()];
      const unsigned before = expected.refused();
      expected.load(ka::gen::generate(kind, count, rng()), defaults);
      if (expected.refused() == before) {
        env.note("driver took %u rules of kind %s", count, ka::gen::kind_name(kind));
        return count;
      }
    }
  }
  throw Abort{"the driver refused every list tried"};
}

ka::Rule random_rule(std::mt19937_64 &rng, uint16_t id) {
  ka::Rule rule = ka::gen::generate(ka::gen::Kind::acl_like, 1, rng())[0];
  rule.rule_id = id;
  return rule;
}

}  // namespace

// GENERATED LISTS OF 1,024 RULES OF EVERY KIND, PROGRAMMED BY THE DRIVER
KA_TEST(driver, acl_driver_lists) {
  std::mt19937_64 &rng = env.rng();
  KtAclDriver driver(env.bus());
  Expected expected(env, driver);
  random_flow_control(env);
  // The fit of every kind is the driver's own target; here a refused list
  // only falls back to another seed or half the size
  for (ka::gen::Kind kind : ka::gen::fit_kinds()) {
    const ka::Defaults defaults{uint8_t(rng()), uint8_t(rng()), uint8_t(rng())};
    load_list(env, expected, rng, {kind}, kFullSize, defaults);
    const ka::RuleList &rules = expected.program().rules;
    std::vector<Frame> frames = edge_frames(rules, rng, 3000);
    for (const Frame &frame : parser_frames(rng)) frames.push_back(frame);
    shuffle(frames, rng);
    run(env, frames, 4000000);
    env.note("%s: %zu rules, %u commits so far", ka::gen::kind_name(kind), rules.size(), unsigned(env.commits()));
  }
  full_flow(env);
  env.check_counters();
}

// INSERTS, DELETES, DEFAULTS AND REBUILDS UNDER TRAFFIC
KA_TEST(driver, acl_driver_updates) {
  std::mt19937_64 &rng = env.rng();
  KtAclDriver driver(env.bus());
  Expected expected(env, driver);
  load_list(env, expected, rng, {ka::gen::Kind::acl_like, ka::gen::Kind::firewall_like}, 256, {1, 2, 3});
  const unsigned refused_before = expected.refused();

  env.source().set_pacing(Pacing::random_gaps, 2.0, env.cycle());
  env.ready_avd(Ready::random(0.9));
  uint16_t next_id = 5000;
  for (unsigned op = 0; op < 80; ++op) {
    // Frames aimed at the list as it is, sent while the driver works
    if (env.source().pending() < 200) env.send(edge_frames(expected.program().rules, rng, 200));
    const size_t size = expected.program().rules.size();
    const unsigned choice = unsigned(rng() % 10);
    if (choice < 5 || size < 8)
      expected.insert(rng() % (size + 1), random_rule(rng, next_id++));
    else if (choice < 8)
      expected.erase(rng() % size);
    else if (choice < 9)
      expected.set_defaults({uint8_t(rng()), uint8_t(rng()), uint8_t(rng())});
    else
      expected.rebuild();
  }
  env.drain(4000000);
  env.expect(expected.refused() == refused_before, "the driver refused %u of the updates",
             expected.refused() - refused_before);
  full_flow(env);
  env.check_counters();
}

// RESET IN THE MIDDLE OF A DRIVER UPDATE, THEN ITS RECOVERY (A5)
KA_TEST(driver, acl_driver_reset_recovery) {
  std::mt19937_64 &rng = env.rng();
  KtAclDriver driver(env.bus());
  Expected expected(env, driver);
  load_list(env, expected, rng, {ka::gen::Kind::firewall_like, ka::gen::Kind::acl_like}, 128, {4, 5, 6});
  uint16_t next_id = 7000;
  for (unsigned round = 0; round < 8; ++round) {
    run(env, edge_frames(expected.program().rules, rng, 300));

    // The reset falls at a random access of an insert; traffic waits, because
    // a commit the driver makes after the reset but before it sees the reset
    // holds rows of unknown state
    // An insert takes a STATUS read and at least the 15 words of its rule row
    env.reset_after(unsigned(rng() % 16));
    expected.insert(rng() % (expected.program().rules.size() + 1), random_rule(rng, next_id++));
    env.disarm_reset();
    env.expect(env.reset_made(), "the reset was not made during the insert");

    // The driver's next call sees the reset and writes its list in full
    expected.recover();
    const uint32_t status = env.read(KA_REG_STATUS);
    env.expect(status & KA_STATUS_PROGRAMMED, "STATUS 0x%08x after the driver's recovery", status);
    run(env, edge_frames(expected.program().rules, rng, 600));
  }
  env.check_counters();
}

// THE TARGETS ON A COMPILED SET OF 1,024 GENERATED RULES
KA_TEST(targets, acl_line_rate_compiled) {
  std::mt19937_64 &rng = env.rng();
  KtAclDriver driver(env.bus());
  Expected expected(env, driver);
  if (load_list(env, expected, rng, ka::gen::fit_kinds(), kFullSize, {0, 1, 2}) != kFullSize)
    env.error("the driver refused a 1,024-rule list of every kind tried");
  std::vector<Frame> frames = edge_frames(expected.program().rules, rng, 20000);
  for (Frame &frame : frames)
    if (frame.bytes.size() > 60) frame.bytes.resize(60);
  full_flow(env);
  env.source().set_pacing(Pacing::line_rate, 0, env.cycle());
  env.clear_figures();
  env.send(frames);
  env.drain(2000000);
  const Figures &figures = env.figures();
  env.figure("1,024 compiled rules: input stall cycles", double(figures.in_stalls), "cycles");
  env.figure("1,024 compiled rules: verdict latency from first beat, max", double(figures.latency_max), "cycles");
  env.expect(figures.in_stalls == 0, "%llu input stall cycles at line rate", (unsigned long long)figures.in_stalls);
  env.expect(figures.latency_max <= 64, "verdict latency %llu cycles above 64",
             (unsigned long long)figures.latency_max);
}

}  // namespace ka_tb
