#include "ka_util.h"

#include <algorithm>

namespace ka_tb {

// FRAMES
Frame frame_of(const ka::frames::Spec &spec) {
  Frame frame;
  frame.bytes = ka::frames::build(spec);
  frame.port = spec.port;
  frame.label = spec.label;
  return frame;
}

Frame frame_of_key(const ka::Key &key, std::mt19937_64 &rng) { return frame_of(ka::frames::spec_for_key(key, rng)); }

std::vector<Frame> edge_frames(const ka::RuleList &rules, std::mt19937_64 &rng, size_t count) {
  std::vector<Frame> frames;
  for (const ka::Key &key : ka::frames::edge_keys(rules, rng, count)) frames.push_back(frame_of_key(key, rng));
  return frames;
}

std::vector<Frame> parser_frames(std::mt19937_64 &rng) {
  std::vector<Frame> frames;
  for (const ka::frames::Spec &spec : ka::frames::parser_cases(rng)) frames.push_back(frame_of(spec));
  return frames;
}

std::vector<Frame> trace(Env &env, const std::string &name) {
  if (env.options().pcap_dir.empty()) throw Abort{"no --pcap-dir given for trace " + name};
  try {
    return tb::read_pcap(env.options().pcap_dir + "/" + name + ".pcap");
  } catch (const std::exception &error) {
    throw Abort{std::string("trace ") + name + ": " + error.what()};
  }
}

std::vector<Frame> small_frames(std::mt19937_64 &rng, size_t count) {
  std::vector<Frame> frames;
  for (size_t i = 0; i < count; ++i) {
    ka::frames::Spec spec;
    spec.saddr = ka::Address::ipv4(uint32_t(rng()));
    spec.daddr = ka::Address::ipv4(uint32_t(rng()));
    spec.sport = uint16_t(rng());
    spec.dport = uint16_t(rng());
    spec.payload = 6;
    spec.port = uint8_t(rng() & 3);
    frames.push_back(frame_of(spec));
  }
  return frames;
}

// PROGRAMS
ka::Program program_of(const ka::RuleList &rules, const ka::Defaults &defaults) {
  ka::Program program;
  program.rules = rules;
  program.defaults = defaults;
  return program;
}

Compiled compile_kind(ka::gen::Kind kind, unsigned count, uint64_t seed, unsigned arena) {
  ka::build::Options options;
  options.arena = arena;
  for (unsigned size = count; size >= 2; size = size * 3 / 4) {
    for (uint64_t attempt = 0; attempt < 4; ++attempt) {
      Compiled compiled;
      compiled.rules = ka::gen::generate(kind, size, seed + attempt);
      compiled.built = ka::build::compile(compiled.rules, options);
      if (compiled.built.fits) return compiled;
    }
  }
  throw Abort{std::string("no list of kind ") + ka::gen::kind_name(kind) + " fits the harness's tree builder"};
}

void check_program(Env &env, const ka::build::Built &built, const ka::Program &program,
                   const std::vector<Frame> &frames) {
  const ka::Image image = built.apply(ka::Image{}, program.defaults);
  unsigned wrong = 0;
  for (const Frame &frame : frames) {
    const ka::Key key = ka::frame_key(frame.bytes, frame.keep_beat, frame.port, env.port_mode());
    const std::optional<ka::Verdict> walked = ka::walk_lookup(image, key);
    if (!walked || *walked != ka::lookup(program, key)) ++wrong;
  }
  if (wrong) throw Abort{"stimulus: the tree builder's program differs from the linear search on " +
                         std::to_string(wrong) + " frames"};
}

// TRAFFIC
void run(Env &env, const std::vector<Frame> &frames, uint64_t timeout) {
  env.send(frames);
  env.drain(timeout);
}

void random_flow_control(Env &env) {
  env.source().set_pacing(Pacing::random_gaps, 3.0, env.cycle());
  env.source().set_beat_gaps(0.1);
  env.ready_pkt(Ready::random(0.7));
  env.ready_avd(Ready::random(0.6));
}

void full_flow(Env &env) {
  env.source().set_pacing(Pacing::back_to_back, 0, env.cycle());
  env.source().set_beat_gaps(0);
  env.ready_pkt(Ready::always());
  env.ready_avd(Ready::always());
}

}  // namespace ka_tb
