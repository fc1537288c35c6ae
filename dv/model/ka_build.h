#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "ka_model.h"

// Tree programs for the harness, built without the driver: the list is split
// between T0 (rules more specific in the source) and T1, and each tree cuts
// address bits from the top until a leaf holds no more rules than its quota.
// Programs are checked against the linear search through walk_lookup, never
// trusted on their own.
namespace ka::build {

struct NodeWrite {
  unsigned level = 1;
  unsigned index = 0;
  Node node;
};

struct RuleWrite {
  unsigned slot = 0;
  Rule rule;
};

struct Built {
  bool fits = false;
  std::string reason;  // when it does not fit
  std::array<Node, 2> roots;
  std::array<uint8_t, 2> quota{};
  std::vector<NodeWrite> nodes;
  std::vector<RuleWrite> rules;
  unsigned depth = 0;  // deepest level holding a node

  // The image after these rows are written over `before`
  Image apply(const Image &before, const Defaults &defaults) const;
};

struct Options {
  unsigned arena = 0;     // 0 or 1: which half of every level and of the rule slots
  unsigned max_width = 8;  // chunk bits per cut at most, fewer where few rules remain
  bool two_trees = true;
  std::array<uint8_t, 2> quota{2, 1};
};

Built compile(const RuleList &rules, const Options &options);

// Root leaf of T0 holding up to three rules in slots first_slot onwards
Built root_leaf(const RuleList &rules, unsigned first_slot);

}  // namespace ka::build
