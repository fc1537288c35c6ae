#include "ka_util.h"
#include "kt_acl_regs.h"

namespace ka_tb {

namespace {

constexpr unsigned kLatencyTarget = 64;
constexpr size_t kDeepEvery = 12;  // one deepest stack among this many frames
constexpr size_t kLineRateFrames = 20000;
constexpr unsigned kDeepLevels = 7;  // cuts of one bit below the root
constexpr unsigned kTree1Offset = 512;  // T1 below the upper half, which the firewall set takes

// Two trees of depth 8, binary cuts of source bits 31:25 in T0 and of
// destination bits 31:25 in T1, leaves at level 7 holding 2 and 1 rules.
// Every rule lies inside its leaf's region, so the walk equals the linear
// search.
Compiled deep_program(std::mt19937_64 &rng) {
  Compiled compiled;
  ka::build::Built &built = compiled.built;
  built.fits = true;
  built.quota = {2, 1};
  built.depth = kDeepLevels;
  for (unsigned tree = 0; tree < 2; ++tree) {
    const unsigned chunk = tree ? 17 : 9;
    const unsigned offset = tree ? kTree1Offset : 0;
    ka::Node root;
    root.leaf = false;
    root.chunk = uint8_t(chunk);
    root.shift = 15;
    root.width = 1;
    root.base = uint16_t(offset);
    built.roots[tree] = root;
    for (unsigned level = 1; level < kDeepLevels; ++level) {
      for (unsigned index = 0; index < (1u << level); ++index) {
        ka::Node node;
        node.leaf = false;
        node.chunk = uint8_t(chunk);
        node.shift = uint8_t(15 - level);
        node.width = 1;
        node.base = uint16_t(offset + 2 * index);
        built.nodes.push_back({level, offset + index, node});
      }
    }
  }
  // Leaves and their rules, region j of the top seven address bits
  ka::RuleList t0;
  ka::RuleList t1;
  for (unsigned j = 0; j < (1u << kDeepLevels); ++j) {
    const uint32_t region = j << 25;
    ka::Rule inner;
    inner.versions = ka::kVersionIpv4;
    inner.source = ka::Address::ipv4(region | (uint32_t(rng()) & 0x01FFFF00u));
    inner.source_length = 96 + 24;
    inner.any_protocol = false;
    inner.protocol = 6;
    inner.action = uint8_t(rng());
    ka::Rule whole;
    whole.versions = ka::kVersionIpv4;
    whole.source = ka::Address::ipv4(region);
    whole.source_length = 96 + 7;
    whole.destination_port_low = uint16_t(rng() % 1024);
    whole.destination_port_high = uint16_t(whole.destination_port_low + rng() % 30000);
    whole.action = uint8_t(rng());
    t0.push_back(inner);
    t0.push_back(whole);
    ka::Rule service;
    service.versions = ka::kVersionIpv4;
    service.destination = ka::Address::ipv4(region);
    service.destination_length = 96 + 7;
    service.source_port_low = uint16_t(rng() % 40000);
    service.source_port_high = uint16_t(service.source_port_low + rng() % 20000);
    service.action = uint8_t(rng());
    t1.push_back(service);
  }
  // List: T1's rule of each region between T0's two, so priorities interleave
  for (unsigned j = 0; j < (1u << kDeepLevels); ++j) {
    compiled.rules.push_back(t0[2 * j]);
    compiled.rules.push_back(t1[j]);
    compiled.rules.push_back(t0[2 * j + 1]);
  }
  ka::number_rules(compiled.rules, 16, 1);
  for (unsigned j = 0; j < (1u << kDeepLevels); ++j) {
    ka::Node leaf0;
    leaf0.count = 2;
    leaf0.slots = {uint16_t(3 * j), uint16_t(3 * j + 2), 0};
    built.nodes.push_back({kDeepLevels, j, leaf0});
    ka::Node leaf1;
    leaf1.count = 1;
    leaf1.slots = {uint16_t(3 * j + 1), 0, 0};
    built.nodes.push_back({kDeepLevels, kTree1Offset + j, leaf1});
  }
  for (size_t i = 0; i < compiled.rules.size(); ++i) built.rules.push_back({unsigned(i), compiled.rules[i]});
  return compiled;
}

// Deepest header stacks the parser accepts, both versions
Frame deepest_frame(std::mt19937_64 &rng, bool ipv6) {
  ka::frames::Spec spec;
  spec.vlans = {0x88A8, 0x8100};
  spec.ipv6 = ipv6;
  spec.saddr = ipv6 ? ka::Address{rng(), rng()} : ka::Address::ipv4(uint32_t(rng()));
  spec.daddr = ipv6 ? ka::Address{rng(), rng()} : ka::Address::ipv4(uint32_t(rng()));
  spec.proto = 6;
  spec.sport = uint16_t(rng());
  spec.dport = uint16_t(rng());
  spec.tcp_options = 40;
  spec.payload = 32;
  if (ipv6)
    spec.extensions = {{0, 16, 0}, {43, 8, 0}, {44, 8, 0}, {60, 24, 0}};
  else
    spec.ihl = 15;
  spec.port = uint8_t(rng() & 3);
  return frame_of(spec);
}

// Rule rows into free slots and commits of the live program, posted so that
// APB is never idle
class Updater {
 public:
  Updater(Env &env, const ka::Program &program, unsigned first_slot)
      : env_(env), program_(program), slot_(first_slot), first_slot_(first_slot) {}

  void poll() {
    if (!env_.apb_idle()) return;
    if (++rows_ % 8 == 0) {
      env_.post_commit(program_);
      return;
    }
    ka::Rule filler;
    filler.rule_id = uint16_t(slot_);
    const auto words = ka::rule_words(filler);
    env_.post(true, KA_REG_RULE_SLOT, slot_);
    for (unsigned w = 0; w < KA_RULE_WORDS; ++w) env_.post(true, uint16_t(KA_REG_RULE_WORD(w)), words[w]);
    slot_ = slot_ + 1 < ka::kSlots ? slot_ + 1 : first_slot_;
  }

 private:
  Env &env_;
  ka::Program program_;
  unsigned slot_;
  unsigned first_slot_;
  uint64_t rows_ = 0;
};

void line_rate_run(Env &env, const std::vector<Frame> &frames, Updater *updater, const char *what) {
  full_flow(env);
  env.source().set_pacing(Pacing::line_rate, 0, env.cycle());
  env.clear_figures();
  env.send(frames);
  while (!env.source().idle()) {
    if (updater) updater->poll();
    env.step();
  }
  env.drain(1000000);
  const Figures &figures = env.figures();
  const double cycles = double(figures.last_accept - figures.first_accept);
  const double mpps = cycles > 0 ? double(figures.packets - 1) / cycles * 480.0 : 0;
  env.figure(std::string(what) + ": input stall cycles", double(figures.in_stalls), "cycles");
  env.figure(std::string(what) + ": accepted rate", mpps, "Mpps");
  env.figure(std::string(what) + ": verdict latency from first beat, max", double(figures.latency_max), "cycles");
  env.expect(figures.in_stalls == 0, "%s: %llu input stall cycles at line rate", what,
             (unsigned long long)figures.in_stalls);
  env.expect(figures.latency_max <= kLatencyTarget, "%s: verdict latency %llu cycles above %u", what,
             (unsigned long long)figures.latency_max, kLatencyTarget);
}

}  // namespace

// 148.8 MPPS OF 64-BYTE FRAMES WITH NO INPUT STALL
KA_TEST(targets, acl_line_rate) {
  std::mt19937_64 &rng = env.rng();
  const Compiled deep = deep_program(rng);
  const ka::Program program = program_of(deep.rules, {1, 2, 3});
  std::vector<Frame> frames = small_frames(rng, kLineRateFrames);
  std::vector<Frame> edges = edge_frames(deep.rules, rng, 4000);
  for (Frame &frame : edges)
    if (frame.bytes.size() > 60) frame.bytes.resize(60);
  frames.insert(frames.end(), edges.begin(), edges.end());
  shuffle(frames, rng);
  check_program(env, deep.built, program, frames);
  env.load(deep.built, program);
  line_rate_run(env, frames, nullptr, "two trees of depth 8, leaves at quota");

  // The same with rule rows and commits as fast as APB allows
  Updater updater(env, program, 1600);
  line_rate_run(env, frames, &updater, "the same during row writes and commits");
  env.note("FORCED_SLOTS %llu", (unsigned long long)env.read_counter(KA_CNT_FORCED_SLOTS));

  // The firewall set of the review through the harness's builder
  Compiled firewall;
  firewall.rules = ka::gen::firewall_hosts_services(300, 300, rng());
  ka::build::Options options;
  options.arena = 1;
  firewall.built = ka::build::compile(firewall.rules, options);
  if (!firewall.built.fits) throw Abort{"firewall set does not fit: " + firewall.built.reason};
  const ka::Program firewall_program = program_of(firewall.rules, {0, 1, 0});
  std::vector<Frame> firewall_frames = edge_frames(firewall.rules, rng, kLineRateFrames);
  for (Frame &frame : firewall_frames)
    if (frame.bytes.size() > 60) frame.bytes.resize(60);
  check_program(env, firewall.built, firewall_program, firewall_frames);
  env.wait_old_retired();
  env.load(firewall.built, firewall_program);
  line_rate_run(env, firewall_frames, nullptr, "firewall set, 600 rules");
  env.check_counters();
}

// LATENCY OF THE DEEPEST HEADER STACKS, KEYS QUEUED, FORCED WRITE SLOTS (A3)
KA_TEST(targets, acl_latency_deepest) {
  std::mt19937_64 &rng = env.rng();
  // A root leaf of three rules takes every rule read, so rows wait for forced slots
  ka::RuleList rules = ka::gen::generate(ka::gen::Kind::acl_like, 3, rng());
  const ka::Program program = program_of(rules, {1, 2, 3});
  env.load(ka::build::root_leaf(rules, 0), program);
  // Deepest stacks among back-to-back 64-byte frames, which fill every issue
  // slot and queue keys up to the admission limit
  std::vector<Frame> frames = small_frames(rng, 6000);
  for (size_t i = 0; i < frames.size(); i += kDeepEvery) frames[i] = deepest_frame(rng, (i / kDeepEvery) % 2);
  full_flow(env);
  env.clear_figures();
  env.send(frames);
  Updater updater(env, program, 8);
  while (!env.source().idle()) {
    updater.poll();
    env.step();
  }
  env.drain(1000000);
  const uint64_t forced = env.read_counter(KA_CNT_FORCED_SLOTS);
  env.figure("deepest stacks among back-to-back frames: verdict latency max", double(env.figures().latency_max),
             "cycles");
  env.figure("forced write slots", double(forced));
  env.figure("first beats, mean spacing", double(env.figures().last_accept - env.figures().first_accept) / double(frames.size()), "cycles");
  env.expect(env.figures().latency_max <= kLatencyTarget, "verdict latency %llu cycles above %u",
             (unsigned long long)env.figures().latency_max, kLatencyTarget);
  env.expect(forced > 0, "no forced write slot happened, so the case was not reached");
}

}  // namespace ka_tb
