#ifndef KT_ACL_COMPILE_H
#define KT_ACL_COMPILE_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "kt_acl_rule.h"

namespace kt_acl {

constexpr unsigned kLevels = 7;  // level memories below the roots
constexpr unsigned kNodes = 2048;
constexpr unsigned kSlots = 2048;
constexpr unsigned kChunks = 19;
constexpr unsigned kWidthMax = 11;
constexpr unsigned kLeafSlots = 3;
constexpr unsigned kTrees = 2;

// Keys a rule matches, as an interval per chunk 1 to 18 and by field in chunk 0
struct Shape {
  std::array<uint16_t, kChunks> low{};
  std::array<uint16_t, kChunks> high{};
  uint8_t l4 = 0;  // bit s accepts L4 state s, after the port-range rule
  uint8_t versions = 0;
  uint8_t ports = 0;
  bool any_protocol = true;
  uint8_t protocol = 0;
  bool empty = false;  // matches no key
};

Shape shape_of(const KtAclRule &rule);

// Keys that reach a node. Chunks 1 to 18 are cut from their top bit down, so
// each is an interval. Chunk 0 is cut by field and kept as fixed bits.
struct Region {
  std::array<uint16_t, kChunks> low{};
  std::array<uint16_t, kChunks> high{};
  uint16_t mask0 = 0;
  uint16_t value0 = 0;

  Region();
};

struct Cut {
  uint8_t chunk = 0;
  uint8_t shift = 0;
  uint8_t width = 0;
};

Region child_region(const Region &region, const Cut &cut, unsigned child);
bool intersects(const Shape &shape, const Region &region);
bool covers(const Shape &shape, const Region &region);

// Rules of `order` that meet the region, up to and including the first that
// covers it. Only these can be the first match of a key in the region.
std::vector<uint32_t> candidates(const std::vector<Shape> &shapes, const std::vector<uint32_t> &order,
                                 const Region &region);

// The region narrowed to the version, L4 state and protocol that all of `rules` share.
// Keys outside it match none of them, so no cut needs to separate them.
Region focus(const std::vector<Shape> &shapes, const std::vector<uint32_t> &rules, const Region &region);

// DECISION TREES
// Nodes form a DAG only through the driver's path copies. A node's level is
// its distance from the root.
struct TreeNode {
  bool leaf = true;
  Cut cut;
  std::vector<uint32_t> children;  // 2^width nodes
  std::vector<uint32_t> rules;     // leaf, indexes into the shapes
};

struct Tree {
  std::vector<TreeNode> nodes;
  uint32_t root = 0;
};

struct BuildOptions {
  unsigned quota = 3;
  double weight = 2.0;  // rows a cut may spend per rule left in oversized children
  unsigned width_cap = kWidthMax;
  bool tapered = false;  // caps the width lower at each level further down
  double pace = 64.0;    // rows a cut may spend per rule its largest child keeps beyond the pace
  unsigned tries = 3;          // cuts tried at a node from level 2 down
  unsigned long retries = 2000;  // in the whole tree
};

// Builds the subtree of a node at `level` (0 for a root) that holds `rules`
// (the candidates of `region`, in list order). Returns the node, or false
// with the reason.
bool build_subtree(const std::vector<Shape> &shapes, const std::vector<uint32_t> &rules, const Region &region,
                   unsigned level, const BuildOptions &options, Tree &tree, uint32_t &node, std::string &reason);

// Tree of a rule list on its own, the rule numbers being list positions
bool build_tree(const std::vector<Shape> &shapes, const std::vector<uint32_t> &order, const BuildOptions &options,
                Tree &tree, std::string &reason);

// COMPILED PROGRAM
struct Usage {
  std::array<unsigned, kLevels + 1> nodes{};  // rows in use per level, 1 to 7
  unsigned rule_slots = 0;
  std::array<unsigned, kTrees> depth{};  // nodes on the longest walk, root included
};

// T0 takes rules more specific in the source, T1 the rest
unsigned preferred_tree(const KtAclRule &rule);

struct Compiled {
  bool fits = false;
  std::string reason;  // when it does not fit
  std::array<Tree, kTrees> trees;
  std::array<uint8_t, kTrees> quota{};
  std::vector<uint8_t> tree_of;  // per rule of the list
  Usage usage;
  double seconds = 0;
  unsigned attempts = 0;
};

struct CompileOptions {
  unsigned level_limit = kNodes / 2;  // rows per level
  unsigned slot_limit = kSlots / 2;
};

// Splits the list between the trees, chooses the quota and builds both,
// trying a few plans and keeping the one with the fewest rows on its fullest
// level among those that fit
Compiled compile(const std::vector<KtAclRule> &rules, const CompileOptions &options = {});

// Rows per level and rule slots of two trees, a shared node counted once
Usage usage_of(const std::array<const Tree *, kTrees> &trees);

}  // namespace kt_acl

#endif
