#pragma once

#include <algorithm>
#include <string>
#include <vector>

#include "ka_env.h"
#include "ka_frames.h"
#include "ka_rulegen.h"

namespace ka_tb {

// FRAMES
Frame frame_of(const ka::frames::Spec &spec);
Frame frame_of_key(const ka::Key &key, std::mt19937_64 &rng);
// Frames aimed at every prefix edge and range end of the rules
std::vector<Frame> edge_frames(const ka::RuleList &rules, std::mt19937_64 &rng, size_t count);
// The model's parser cases: tags, non-IP, unparsed, extension chains, fragments, cuts
std::vector<Frame> parser_frames(std::mt19937_64 &rng);
// Frames of a trace written by gen_acl_pcaps.py; a missing trace ends the test
std::vector<Frame> trace(Env &env, const std::string &name);
// 64-byte IPv4 TCP frames with random addresses and ports
std::vector<Frame> small_frames(std::mt19937_64 &rng, size_t count);
template <class T>
void shuffle(std::vector<T> &items, std::mt19937_64 &rng) {
  std::shuffle(items.begin(), items.end(), rng);
}

// PROGRAMS
ka::Program program_of(const ka::RuleList &rules, const ka::Defaults &defaults);
// A generated list of one kind that the harness's own tree builder fits,
// the largest of the sizes tried. Throws when none fits.
struct Compiled {
  ka::RuleList rules;
  ka::build::Built built;
};
Compiled compile_kind(ka::gen::Kind kind, unsigned count, uint64_t seed, unsigned arena);
// The built program against the linear search for every frame, before any is
// sent, so that a fault of the builder is never charged to the design
void check_program(Env &env, const ka::build::Built &built, const ka::Program &program,
                   const std::vector<Frame> &frames);

// TRAFFIC
// Sends the frames and waits until every verdict is checked
void run(Env &env, const std::vector<Frame> &frames, uint64_t timeout = 400000);
// Random valid gaps on s_pkt and random backpressure on both outputs
void random_flow_control(Env &env);
void full_flow(Env &env);

}  // namespace ka_tb
