#pragma once

#include <functional>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_tree.h"

namespace tb {

enum class Class {
  keyed,        // keyed with an L4 header
  no_l4,        // keyed without an L4 header
  not_keyed,    // not keyed, no parse error
  parse_error,  // not keyed because of a parse error
  unkeyed,      // not keyed, parse error either way
};

// Sweep done and CTRL written when it differs from its reset value
void start(Env &env, uint32_t ctrl = kt::kCtrlReset);

// Send frames, drain, and return the index of their first verdict in the log
size_t run(Env &env, const std::vector<Frame> &frames);

// Verdict classes by frame label; the classifier returns false to skip a frame
void expect_classes(Env &env, const std::vector<Frame> &frames, size_t first,
                    const std::function<bool(const Frame &, Class &)> &classify);

// Every counter, OCCUPANCY, INFLIGHT and STATUS, read and checked by the model
void read_all_counters(Env &env);

// Label helpers
bool starts_with(const std::string &text, const std::string &prefix);
bool contains(const std::string &text, const std::string &part);

// IPv4 total length of an untagged frame
unsigned ipv4_length(const Frame &frame);

// Frames with TUSER set to one port
std::vector<Frame> frames_with_port(std::vector<Frame> frames, uint8_t port);

// Independent check of the logs since the last reset: verdict k carries seq k,
// every keyed hit finds a live flow, and every export's count equals the
// packets of the flow life it ends, placed by next_seq. Returns the packets
// of lives still in the table.
uint64_t check_flow_lives(Env &env);

// Keep a frame list flowing into the source until done() or the cycle limit
void feed(Env &env, const std::vector<Frame> &frames, const std::function<bool()> &done, uint64_t limit,
          size_t low_water = 32);

// Forces an illegal keep value on a random beat of some frames
void inject_keep_faults(std::vector<Frame> &frames, std::mt19937_64 &rng, double probability);

// Frames first to first + count
std::vector<Frame> slice(const std::vector<Frame> &frames, size_t first, size_t count);

// Exports of one reason in the log, from index first on
std::vector<kt::ExportRecord> exports_of(const Env &env, kt::ExportReason reason, size_t first = 0);

}  // namespace tb
