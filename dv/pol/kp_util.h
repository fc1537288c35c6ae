#pragma once

#include <vector>

#include "kp_env.h"

namespace kp_tb {

// Frames of synthetic flows
Frame frame_of(const kp::FlowId &flow, unsigned length, uint8_t port = 0);
Frame raw_frame(const std::vector<uint8_t> &bytes, uint8_t port = 0);

// Verdict word of a class, other bits random
uint64_t verdict_word(std::mt19937_64 &rng, unsigned cls);

// Flow `index` of a class under kt_top's port tree (class = source port >> 12)
kp::FlowId class_flow(unsigned cls, unsigned index);

// Class-map entries
kp::ClassEntry policer(unsigned profile, bool red_drop);
kp::ClassEntry pacer(unsigned profile);
kp::ClassEntry two_rate(unsigned committed, unsigned peak, bool red_drop);
kp::ClassEntry policed_pacer(unsigned policer_profile, unsigned pacer_profile, bool red_drop);

// Sweep done; chained builds get the port tree in kt_top
void setup(Env &env, bool chained);

// Direct mode: time frozen at time_ns until the frame's first beat is taken
void send_at(Env &env, const Frame &frame, uint64_t verdict, uint64_t time_ns);

// Drain, then the counters against the model
void finish_checks(Env &env);

// Extended verdicts in the log from index first on with a predicate
size_t count_pvd(const Env &env, size_t first, const std::function<bool(const kp::Extended &)> &predicate);

// Keep frames flowing until done() or the cycle limit
void feed(Env &env, const std::function<void()> &push_one, const std::function<bool()> &done, uint64_t limit,
          size_t low_water = 16);

}  // namespace kp_tb
