#include "kt_acl_compile.h"

#include <algorithm>
#include <bitset>
#include <chrono>
#include <cmath>
#include <set>

namespace kt_acl {

namespace {

// Cuts tried again after a subtree fails, for the whole of one tree
thread_local unsigned long retries_left = 0;

constexpr unsigned kIpv4Bits = 32;
constexpr unsigned kAddressBits = 128;
constexpr unsigned kFirstSourceChunk = 3;
constexpr unsigned kFirstDestinationChunk = 11;
constexpr unsigned kAddressChunks = 8;
constexpr uint16_t kChunkMask = 0xFFFF;
constexpr uint16_t kZeroBits0 = 0xE000;  // chunk 0 bits 15:13, always zero

// CHUNK 0 FIELDS
struct Field {
  unsigned lsb;
  unsigned width;
  unsigned values;  // values a key can hold
};

constexpr Field kL4Field = {11, 2, 3};
constexpr Field kVersionField = {10, 1, 2};
constexpr Field kPortField = {8, 2, 4};

constexpr unsigned kBits0 = 13;  // chunk 0 bits a key can set
constexpr unsigned kL4Present = 0;
constexpr uint8_t kTransports[] = {6, 17};  // TCP and UDP

uint16_t address_chunk(const KtAclAddr &address, unsigned index)
{
  const uint64_t half = index < 4 ? address.high : address.low;
  return uint16_t(half >> (48 - 16 * (index % 4)));
}

void set_prefix(Shape &shape, unsigned first_chunk, const KtAclAddr &address, unsigned length)
{
  length = std::min(length, kAddressBits);
  for (unsigned index = 0; index < kAddressChunks; ++index) {
    const unsigned chunk = first_chunk + index;
    const int bits = std::clamp(int(length) - int(16 * index), 0, 16);
    const uint16_t mask = uint16_t(kChunkMask << (16 - bits));
    const uint16_t value = address_chunk(address, index);
    shape.low[chunk] = bits ? uint16_t(value & mask) : 0;
    shape.high[chunk] = bits ? uint16_t((value & mask) | uint16_t(~mask)) : kChunkMask;
  }
}

// Values of a field that the fixed bits of chunk 0 leave possible, as a bit set
uint32_t field_values(const Field &field, uint16_t mask, uint16_t value)
{
  const uint32_t field_mask = (1u << field.width) - 1u;
  const uint32_t fixed = (mask >> field.lsb) & field_mask;
  const uint32_t bits = (value >> field.lsb) & field_mask;
  uint32_t set = 0;
  for (uint32_t x = 0; x < field.values && x < 32; ++x)
    if ((x & fixed) == (bits & fixed)) set |= 1u << x;
  return set;
}

bool protocol_possible(uint16_t mask, uint16_t value, uint8_t protocol)
{
  return ((protocol ^ value) & mask & 0xFF) == 0;
}

// A key whose L4 state is present carries TCP or UDP. Of the keys of a rule
// in the region, those are the only ones when `l4` holds present alone.
bool transport_only(uint32_t l4) { return l4 == 1u << kL4Present; }

bool protocol_meets(const Shape &shape, uint32_t l4, uint16_t mask, uint16_t value)
{
  if (!shape.any_protocol && !protocol_possible(mask, value, shape.protocol)) return false;
  if (!transport_only(l4)) return true;
  for (uint8_t protocol : kTransports)
    if ((shape.any_protocol || shape.protocol == protocol) && protocol_possible(mask, value, protocol)) return true;
  return false;
}

// Whether every protocol a key of the region can carry, with L4 states `l4`, is `protocol`
bool protocol_fixed(uint32_t l4, uint16_t mask, uint16_t value, uint8_t protocol)
{
  if (!transport_only(l4)) return (mask & 0xFF) == 0xFF && (value & 0xFF) == protocol;
  for (uint8_t other : kTransports)
    if (other != protocol && protocol_possible(mask, value, other)) return false;
  return true;
}

bool chunk0_meets(const Shape &shape, uint16_t mask, uint16_t value)
{
  if (value & mask & kZeroBits0) return false;
  const uint32_t l4 = field_values(kL4Field, mask, value) & shape.l4;
  if (!l4) return false;
  if (!(field_values(kVersionField, mask, value) & shape.versions)) return false;
  if (!(field_values(kPortField, mask, value) & shape.ports)) return false;
  return protocol_meets(shape, l4, mask, value);
}

bool chunk0_covers(const Shape &shape, uint16_t mask, uint16_t value)
{
  const uint32_t l4 = field_values(kL4Field, mask, value);
  const uint32_t versions = field_values(kVersionField, mask, value);
  const uint32_t ports = field_values(kPortField, mask, value);
  if ((l4 & ~uint32_t(shape.l4)) || (versions & ~uint32_t(shape.versions)) || (ports & ~uint32_t(shape.ports)))
    return false;
  return shape.any_protocol || protocol_fixed(l4, mask, value, shape.protocol);
}

// Whether `outer` matches every key of the region that `inner` matches
bool covers_within(const Shape &outer, const Shape &inner, const Region &region)
{
  for (unsigned chunk = 1; chunk < kChunks; ++chunk) {
    if (outer.low[chunk] > std::max(inner.low[chunk], region.low[chunk])) return false;
    if (outer.high[chunk] < std::min(inner.high[chunk], region.high[chunk])) return false;
  }
  const uint32_t l4 = field_values(kL4Field, region.mask0, region.value0) & inner.l4;
  if (l4 & ~uint32_t(outer.l4)) return false;
  if (field_values(kVersionField, region.mask0, region.value0) & inner.versions & ~uint32_t(outer.versions))
    return false;
  if (field_values(kPortField, region.mask0, region.value0) & inner.ports & ~uint32_t(outer.ports)) return false;
  if (outer.any_protocol) return true;
  if (!inner.any_protocol) return inner.protocol == outer.protocol;
  return protocol_fixed(l4, region.mask0, region.value0, outer.protocol);
}

// An IPv4 key has zeros above bit 31 of both addresses, and a key without L4
// has zero ports, so the region is narrowed to them once chunk 0 says so
void restrict_keys(Region &region)
{
  const uint16_t version_bit = uint16_t(1u << kVersionField.lsb);
  if ((region.mask0 & version_bit) && !(region.value0 & version_bit)) {
    for (unsigned index = 0; index + 2 < kAddressChunks; ++index) {
      region.low[kFirstSourceChunk + index] = region.high[kFirstSourceChunk + index] = 0;
      region.low[kFirstDestinationChunk + index] = region.high[kFirstDestinationChunk + index] = 0;
    }
  }
  const uint16_t l4_bits = uint16_t(3u << kL4Field.lsb);
  if ((region.mask0 & l4_bits) == l4_bits && (region.value0 & l4_bits)) {
    region.low[1] = region.high[1] = 0;
    region.low[2] = region.high[2] = 0;
  }
}

unsigned free_bits(const Region &region, unsigned chunk)
{
  const uint32_t size = uint32_t(region.high[chunk]) - region.low[chunk] + 1;
  unsigned bits = 0;
  while ((1u << bits) < size) ++bits;
  return bits;
}

// KEYS LEFT UNMATCHED
// A box of keys, each field a range or a set. Rules hidden by the union of
// earlier rules, which no single earlier rule covers, are found by taking
// every rule's box away from the region's in list order.
struct Box {
  std::array<uint16_t, kChunks> low{};
  std::array<uint16_t, kChunks> high{};
  uint32_t l4 = 0;
  uint32_t versions = 0;
  uint32_t ports = 0;
  std::bitset<256> protocols;
};

constexpr size_t kBoxLimit = 512;
constexpr size_t kHiddenSearch = 48;

std::bitset<256> protocols_of(const Shape &shape)
{
  std::bitset<256> set;
  if (shape.any_protocol)
    set.set();
  else
    set.set(shape.protocol);
  return set;
}

bool box_meets(const Box &box, const Shape &shape, const std::bitset<256> &protocols)
{
  for (unsigned chunk = 1; chunk < kChunks; ++chunk)
    if (shape.low[chunk] > box.high[chunk] || shape.high[chunk] < box.low[chunk]) return false;
  return (box.l4 & shape.l4) && (box.versions & shape.versions) && (box.ports & shape.ports)
         && (box.protocols & protocols).any();
}

// Pieces of the box outside the rule
void box_subtract(const Box &box, const Shape &shape, const std::bitset<256> &protocols, std::vector<Box> &out)
{
  if (!box_meets(box, shape, protocols)) {
    out.push_back(box);
    return;
  }
  Box rest = box;
  for (unsigned chunk = 1; chunk < kChunks; ++chunk) {
    if (rest.low[chunk] < shape.low[chunk]) {
      Box piece = rest;
      piece.high[chunk] = uint16_t(shape.low[chunk] - 1);
      out.push_back(piece);
      rest.low[chunk] = shape.low[chunk];
    }
    if (rest.high[chunk] > shape.high[chunk]) {
      Box piece = rest;
      piece.low[chunk] = uint16_t(shape.high[chunk] + 1);
      out.push_back(piece);
      rest.high[chunk] = shape.high[chunk];
    }
  }
  auto split_set = [&](uint32_t Box::*field, uint32_t accepted) {
    if (rest.*field & ~accepted) {
      Box piece = rest;
      piece.*field = rest.*field & ~accepted;
      out.push_back(piece);
      rest.*field &= accepted;
    }
  };
  split_set(&Box::l4, shape.l4);
  split_set(&Box::versions, shape.versions);
  split_set(&Box::ports, shape.ports);
  if ((rest.protocols & ~protocols).any()) {
    Box piece = rest;
    piece.protocols = rest.protocols & ~protocols;
    out.push_back(piece);
  }
}

// Drops from `rules` those that match no key of the region left unmatched by
// the rules ahead of them. Keeps the list as it is when the boxes grow past
// the limit.
void refine(const std::vector<Shape> &shapes, const Region &region, std::vector<uint32_t> &rules)
{
  Box whole;
  whole.low = region.low;
  whole.high = region.high;
  whole.versions = field_values(kVersionField, region.mask0, region.value0);
  whole.ports = field_values(kPortField, region.mask0, region.value0);
  for (unsigned protocol = 0; protocol < 256; ++protocol)
    if (protocol_possible(region.mask0, region.value0, uint8_t(protocol))) whole.protocols.set(protocol);
  const uint32_t l4 = field_values(kL4Field, region.mask0, region.value0);

  // keys with L4 present carry TCP or UDP, the others any protocol
  std::vector<Box> open;
  Box present = whole;
  present.l4 = l4 & (1u << kL4Present);
  present.protocols.reset();
  for (uint8_t protocol : kTransports)
    if (whole.protocols.test(protocol)) present.protocols.set(protocol);
  if (present.l4 && present.protocols.any()) open.push_back(present);
  Box other = whole;
  other.l4 = l4 & ~(1u << kL4Present);
  if (other.l4 && other.protocols.any()) open.push_back(other);

  std::vector<uint32_t> kept;
  std::vector<Box> next;
  for (size_t i = 0; i < rules.size(); ++i) {
    const Shape &shape = shapes[rules[i]];
    const std::bitset<256> protocols = protocols_of(shape);
    bool meets = false;
    for (const Box &box : open) meets = meets || box_meets(box, shape, protocols);
    if (!meets) continue;
    kept.push_back(rules[i]);
    next.clear();
    for (const Box &box : open) box_subtract(box, shape, protocols, next);
    if (next.size() > kBoxLimit) {
      kept.insert(kept.end(), rules.begin() + long(i) + 1, rules.end());
      break;
    }
    open.swap(next);
    if (open.empty()) break;
  }
  rules.swap(kept);
}

// SPECIFICITY
unsigned range_bits(uint16_t low, uint16_t high)
{
  const uint32_t size = uint32_t(high) - low + 1;
  unsigned bits = 16;
  while (bits && (1u << (16 - bits)) < size) --bits;
  return bits;
}

unsigned prefix_bits(uint8_t versions, unsigned length)
{
  length = std::min(length, kAddressBits);
  if ((versions & 3) == 1) return length > kAddressBits - kIpv4Bits ? length - (kAddressBits - kIpv4Bits) : 0;
  return length / 4;
}

// CUT SEARCH
struct Candidate {
  Cut cut;
  std::vector<uint16_t> sizes;
  unsigned sum = 0;
  unsigned largest = 0;
  unsigned oversized = 0;  // rules in children above the quota
};

class CutSearch {
 public:
  CutSearch(const std::vector<Shape> &shapes, const std::vector<uint32_t> &rules, const Region &region)
      : shapes_(shapes), rules_(rules), region_(region)
  {
    uncovered_count_.resize(rules.size());
    uncovered_chunk_.resize(rules.size());
    for (size_t p = 0; p < rules.size(); ++p) {
      const Shape &shape = shapes[rules[p]];
      unsigned count = 0;
      unsigned first = 0;
      if (!chunk0_covers(shape, region.mask0, region.value0)) {
        ++count;
        first = 0;
      }
      for (unsigned chunk = 1; chunk < kChunks; ++chunk) {
        if (shape.low[chunk] > region.low[chunk] || shape.high[chunk] < region.high[chunk]) {
          if (!count) first = chunk;
          ++count;
        }
      }
      uncovered_count_[p] = count;
      uncovered_chunk_[p] = uint8_t(first);
    }
  }

  // Whether some rule does not span the whole region in the chunk
  bool informative(unsigned chunk) const
  {
    for (size_t p = 0; p < rules_.size(); ++p) {
      const Shape &shape = shapes_[rules_[p]];
      if (chunk == 0) {
        if (!chunk0_covers(shape, region_.mask0, region_.value0)) return true;
      } else if (shape.low[chunk] > region_.low[chunk] || shape.high[chunk] < region_.high[chunk]) {
        return true;
      }
    }
    return false;
  }

  void evaluate(const Cut &cut, unsigned quota, Candidate &candidate) const
  {
    const unsigned children = 1u << cut.width;
    candidate.cut = cut;
    candidate.sizes.assign(children, 0);
    std::vector<uint32_t> next(children + 1);
    for (unsigned j = 0; j <= children; ++j) next[j] = j;
    auto find = [&](uint32_t j) {
      uint32_t root = j;
      while (next[root] != root) root = next[root];
      while (next[j] != root) {
        const uint32_t up = next[j];
        next[j] = root;
        j = up;
      }
      return root;
    };

    for (size_t p = 0; p < rules_.size(); ++p) {
      const Shape &shape = shapes_[rules_[p]];
      const bool may_cover = uncovered_count_[p] == 0 || (uncovered_count_[p] == 1 && uncovered_chunk_[p] == cut.chunk);
      if (cut.chunk == 0) {
        const uint16_t window = uint16_t(((1u << cut.width) - 1u) << cut.shift);
        for (uint32_t j = find(0); j < children; j = find(j + 1)) {
          const uint16_t mask = region_.mask0 | window;
          const uint16_t value = uint16_t(region_.value0 | (j << cut.shift));
          if (!chunk0_meets(shape, mask, value)) continue;
          ++candidate.sizes[j];
          if (may_cover && chunk0_covers(shape, mask, value)) next[j] = j + 1;
        }
        continue;
      }
      const uint32_t base = region_.low[cut.chunk];
      const uint32_t low = std::max(shape.low[cut.chunk], region_.low[cut.chunk]) - base;
      const uint32_t high = std::min(shape.high[cut.chunk], region_.high[cut.chunk]) - base;
      const uint32_t first = low >> cut.shift;
      const uint32_t last = high >> cut.shift;
      for (uint32_t j = find(first); j <= last; j = find(j + 1)) ++candidate.sizes[j];
      if (may_cover) {
        const uint32_t step = 1u << cut.shift;
        const uint32_t full_first = (low + step - 1) >> cut.shift;
        const int64_t full_last = int64_t((high + 1) >> cut.shift) - 1;
        for (int64_t j = find(full_first); j <= full_last; j = find(uint32_t(j) + 1)) next[j] = uint32_t(j) + 1;
      }
    }

    candidate.sum = candidate.largest = candidate.oversized = 0;
    for (uint16_t size : candidate.sizes) {
      candidate.sum += size;
      candidate.largest = std::max<unsigned>(candidate.largest, size);
      if (size > quota) candidate.oversized += size;
    }
  }

 private:
  const std::vector<Shape> &shapes_;
  const std::vector<uint32_t> &rules_;
  const Region &region_;
  std::vector<unsigned> uncovered_count_;
  std::vector<uint8_t> uncovered_chunk_;
};

// Cuts worth trying at a node, best first: the best of each chunk, then cuts
// that make no progress but zoom in
std::vector<Cut> rank_cuts(const std::vector<Shape> &shapes, const std::vector<uint32_t> &rules, const Region &region,
                           unsigned level, const BuildOptions &options, size_t limit)
{
  const CutSearch search(shapes, rules, region);
  const unsigned count = unsigned(rules.size());
  const bool last_cut = level + 1 == kLevels;
  const unsigned levels_left = kLevels - level;

  struct Scored {
    Cut cut;
    double score = 0;
    bool valid = false;
  };
  std::array<Scored, kChunks> progress{};
  std::array<Scored, kChunks> zoom{};
  Candidate candidate;
  static const unsigned kTaperedCaps[kLevels] = {11, 11, 10, 8, 7, 6, 5};
  const unsigned cap = std::min(options.width_cap, options.tapered ? kTaperedCaps[level] : kWidthMax);

  auto consider = [&](const Cut &cut, unsigned bits) {
    search.evaluate(cut, options.quota, candidate);
    const double rows = double(1u << cut.width);
    Scored *slot = nullptr;
    double score = 0;
    if (last_cut) {
      if (candidate.largest > options.quota) return;
      slot = &progress[cut.chunk];
      score = rows;
    } else if (candidate.largest < count) {
      // a cut that shrinks the largest child too little for the levels left pays for it
      const double target = double(count) * std::pow(double(options.quota) / count, 1.0 / levels_left);
      const double excess = std::max(0.0, double(candidate.largest) - target);
      const double pressure = options.weight * double(1u << level);
      slot = &progress[cut.chunk];
      score = rows + pressure * candidate.oversized + pressure * excess * options.pace;
    } else {
      // a zooming cut spends at least its share of the chunk's bits
      if (cut.chunk != 0 && cut.width < (bits + levels_left - 1) / levels_left) return;
      slot = &zoom[cut.chunk];
      score = double(candidate.sum) * 4096.0 + rows;
    }
    if (!slot->valid || score < slot->score) *slot = Scored{cut, score, true};
  };

  for (unsigned chunk = 0; chunk < kChunks; ++chunk) {
    if (!search.informative(chunk)) continue;
    if (chunk == 0) {
      for (unsigned lsb = 0; lsb < kBits0; ++lsb) {
        for (unsigned width = 1; lsb + width <= kBits0 && width <= cap; ++width) {
          const uint16_t bits = uint16_t(((1u << width) - 1u) << lsb);
          if (region.mask0 & bits) break;
          consider(Cut{0, uint8_t(lsb), uint8_t(width)}, kBits0);
        }
      }
      continue;
    }
    const unsigned bits = free_bits(region, chunk);
    const unsigned widest = std::min(bits, cap);
    for (unsigned width = 1; width <= widest; ++width) consider(Cut{uint8_t(chunk), uint8_t(bits - width), uint8_t(width)}, bits);
  }

  auto by_score = [](const Scored &a, const Scored &b) {
    if (a.valid != b.valid) return a.valid;
    return a.score < b.score;
  };
  std::sort(progress.begin(), progress.end(), by_score);
  std::sort(zoom.begin(), zoom.end(), by_score);
  std::vector<Cut> ranked;

  // A wide cut that only narrows a few children is often cheaper as two
  // steps of half the width, when the levels allow
  const Scored &best = progress.front();
  if (best.valid && !last_cut && best.cut.chunk != 0 && best.cut.width >= 4 && levels_left >= 3) {
    const unsigned half = (best.cut.width + 1) / 2;
    const Cut step{best.cut.chunk, uint8_t(best.cut.shift + best.cut.width - half), uint8_t(half)};
    search.evaluate(step, options.quota, candidate);
    unsigned crowded = 0;
    for (uint16_t size : candidate.sizes) crowded += size > options.quota ? 1 : 0;
    const double two_steps = double(1u << half) + double(crowded) * double(1u << (best.cut.width - half));
    if (two_steps < double(1u << best.cut.width)) ranked.push_back(step);
  }

  for (const Scored &entry : progress)
    if (entry.valid && ranked.size() < limit) ranked.push_back(entry.cut);
  for (const Scored &entry : zoom)
    if (entry.valid && ranked.size() < limit) ranked.push_back(entry.cut);
  return ranked;
}

uint32_t add_leaf(Tree &tree, const std::vector<uint32_t> &rules)
{
  TreeNode leaf;
  leaf.rules = rules;
  tree.nodes.push_back(std::move(leaf));
  return uint32_t(tree.nodes.size() - 1);
}

void walk_usage(const Tree &tree, uint32_t node, unsigned level, std::vector<bool> &seen, Usage &usage,
                unsigned &depth, std::set<uint32_t> &rules)
{
  const TreeNode &entry = tree.nodes[node];
  depth = std::max(depth, level + 1);
  if (entry.leaf) {
    rules.insert(entry.rules.begin(), entry.rules.end());
    return;
  }
  if (seen[node]) return;
  seen[node] = true;
  usage.nodes[level + 1] += unsigned(entry.children.size());
  for (uint32_t child : entry.children) walk_usage(tree, child, level + 1, seen, usage, depth, rules);
}

}  // namespace

// SHAPES AND REGIONS
Shape shape_of(const KtAclRule &rule)
{
  Shape shape;
  shape.versions = rule.versions & 3;
  shape.ports = rule.port_mask & 0xF;
  shape.l4 = rule.l4_states & 7;
  if (rule.has_port_range()) shape.l4 &= 1;
  shape.any_protocol = rule.any_protocol;
  shape.protocol = rule.protocol;
  shape.low[0] = 0;
  shape.high[0] = kChunkMask;
  shape.low[1] = rule.source_port_low;
  shape.high[1] = rule.source_port_high;
  shape.low[2] = rule.destination_port_low;
  shape.high[2] = rule.destination_port_high;
  set_prefix(shape, kFirstSourceChunk, rule.source, rule.source_length);
  set_prefix(shape, kFirstDestinationChunk, rule.destination, rule.destination_length);
  shape.empty = !shape.versions || !shape.ports || !shape.l4 || rule.source_port_low > rule.source_port_high
                || rule.destination_port_low > rule.destination_port_high;
  return shape;
}

Region::Region()
{
  low.fill(0);
  high.fill(kChunkMask);
}

Region child_region(const Region &region, const Cut &cut, unsigned child)
{
  Region result = region;
  if (cut.chunk == 0) {
    result.mask0 = uint16_t(region.mask0 | (((1u << cut.width) - 1u) << cut.shift));
    result.value0 = uint16_t(region.value0 | (child << cut.shift));
    restrict_keys(result);
    return result;
  }
  const uint32_t low = region.low[cut.chunk] + (uint32_t(child) << cut.shift);
  result.low[cut.chunk] = uint16_t(low);
  result.high[cut.chunk] = uint16_t(low + (1u << cut.shift) - 1u);
  return result;
}

bool intersects(const Shape &shape, const Region &region)
{
  if (shape.empty) return false;
  for (unsigned chunk = 1; chunk < kChunks; ++chunk)
    if (shape.low[chunk] > region.high[chunk] || shape.high[chunk] < region.low[chunk]) return false;
  return chunk0_meets(shape, region.mask0, region.value0);
}

bool covers(const Shape &shape, const Region &region)
{
  if (shape.empty) return false;
  for (unsigned chunk = 1; chunk < kChunks; ++chunk)
    if (shape.low[chunk] > region.low[chunk] || shape.high[chunk] < region.high[chunk]) return false;
  return chunk0_covers(shape, region.mask0, region.value0);
}

namespace {

std::vector<uint32_t> first_candidates(const std::vector<Shape> &shapes, const std::vector<uint32_t> &order,
                                       const Region &region)
{
  std::vector<uint32_t> result;
  for (uint32_t rule : order) {
    const Shape &shape = shapes[rule];
    if (!intersects(shape, region)) continue;
    // long lists are cut again anyway, so only short ones are searched for hidden rules
    bool hidden = false;
    for (size_t k = 0; k < result.size() && result.size() < kHiddenSearch; ++k) {
      const uint32_t earlier = result[k];
      if (covers_within(shapes[earlier], shape, region)) {
        hidden = true;
        break;
      }
    }
    if (hidden) continue;
    result.push_back(rule);
    if (covers(shape, region)) break;
  }
  return result;
}

}  // namespace

Region focus(const std::vector<Shape> &shapes, const std::vector<uint32_t> &rules, const Region &region)
{
  // Keys outside every rule that can match in the region match nothing, so
  // the region is taken as the version, L4 state and protocol that all those
  // rules share, when they share one
  Region result = region;
  uint32_t versions = 0;
  uint32_t l4 = 0;
  bool one_protocol = !rules.empty();
  for (uint32_t rule : rules) {
    const Shape &shape = shapes[rule];
    versions |= shape.versions;
    l4 |= shape.l4;
    one_protocol = one_protocol && !shape.any_protocol && shape.protocol == shapes[rules.front()].protocol;
  }
  if (one_protocol && protocol_possible(region.mask0, region.value0, shapes[rules.front()].protocol)) {
    result.mask0 |= 0xFF;
    result.value0 = uint16_t((result.value0 & ~0xFFu) | shapes[rules.front()].protocol);
  }
  const uint16_t version_bits = uint16_t(1u << kVersionField.lsb);
  if (!(region.mask0 & version_bits) && (versions == 1u || versions == 2u)) {
    result.mask0 |= version_bits;
    result.value0 = uint16_t(result.value0 | (versions == 2u ? version_bits : 0));
  }
  const uint16_t l4_bits = uint16_t(3u << kL4Field.lsb);
  if (!(region.mask0 & l4_bits) && l4 && !(l4 & (l4 - 1))) {
    unsigned state = 0;
    while (!((l4 >> state) & 1)) ++state;
    result.mask0 |= l4_bits;
    result.value0 = uint16_t(result.value0 | (state << kL4Field.lsb));
  }
  restrict_keys(result);
  return result;
}

std::vector<uint32_t> candidates(const std::vector<Shape> &shapes, const std::vector<uint32_t> &order,
                                 const Region &region)
{
  std::vector<uint32_t> result = first_candidates(shapes, order, region);
  const Region focused = focus(shapes, result, region);
  if (focused.mask0 != region.mask0) result = first_candidates(shapes, result, focused);
  if (result.size() > kLeafSlots - 1 && result.size() < kHiddenSearch) refine(shapes, focused, result);
  return result;
}


// TREES
bool build_subtree(const std::vector<Shape> &shapes, const std::vector<uint32_t> &rules, const Region &region,
                   unsigned level, const BuildOptions &options, Tree &tree, uint32_t &node, std::string &reason)
{
  if (rules.size() <= options.quota) {
    node = add_leaf(tree, rules);
    return true;
  }
  if (level >= kLevels) {
    reason = "depth: more than " + std::to_string(options.quota) + " rules left at level 7";
    return false;
  }
  const size_t tries = level >= 2 && retries_left > 0 ? options.tries : 1;
  const Region focused = focus(shapes, rules, region);
  const std::vector<Cut> cuts = rank_cuts(shapes, rules, focused, level, options, tries);
  if (cuts.empty()) {
    reason = level + 1 == kLevels ? "depth: no cut at level 6 leaves every child within the quota"
                                  : "rules that no cut separates";
    return false;
  }

  const size_t mark = tree.nodes.size();
  for (const Cut &cut : cuts) {
    if (&cut != &cuts.front()) {
      if (retries_left == 0) break;
      --retries_left;
      tree.nodes.resize(mark);
    }
    const unsigned children = 1u << cut.width;
    std::vector<uint32_t> child_nodes(children);
    bool built = true;
    for (unsigned j = 0; j < children && built; ++j) {
      const Region child = child_region(focused, cut, j);
      const std::vector<uint32_t> subset = candidates(shapes, rules, child);
      built = build_subtree(shapes, subset, child, level + 1, options, tree, child_nodes[j], reason);
    }
    if (!built) continue;
    TreeNode inner;
    inner.leaf = false;
    inner.cut = cut;
    inner.children = std::move(child_nodes);
    tree.nodes.push_back(std::move(inner));
    node = uint32_t(tree.nodes.size() - 1);
    return true;
  }
  return false;
}

bool build_tree(const std::vector<Shape> &shapes, const std::vector<uint32_t> &order, const BuildOptions &options,
                Tree &tree, std::string &reason)
{
  tree = Tree{};
  retries_left = options.retries;
  const Region everything;
  return build_subtree(shapes, candidates(shapes, order, everything), everything, 0, options, tree, tree.root,
                       reason);
}

Usage usage_of(const std::array<const Tree *, kTrees> &trees)
{
  Usage usage;
  std::set<uint32_t> rules;
  for (unsigned t = 0; t < kTrees; ++t) {
    std::vector<bool> seen(trees[t]->nodes.size(), false);
    unsigned depth = 0;
    std::set<uint32_t> tree_rules;
    if (!trees[t]->nodes.empty()) walk_usage(*trees[t], trees[t]->root, 0, seen, usage, depth, tree_rules);
    usage.depth[t] = depth;
    rules.insert(tree_rules.begin(), tree_rules.end());
  }
  usage.rule_slots = unsigned(rules.size());
  return usage;
}

// SPLIT AND PLANS
unsigned preferred_tree(const KtAclRule &rule)
{
  const unsigned source = prefix_bits(rule.versions, rule.source_length)
                          + range_bits(rule.source_port_low, rule.source_port_high);
  const unsigned destination = prefix_bits(rule.versions, rule.destination_length)
                               + range_bits(rule.destination_port_low, rule.destination_port_high);
  return source > destination ? 0 : 1;
}

Compiled compile(const std::vector<KtAclRule> &rules, const CompileOptions &options)
{
  const auto start = std::chrono::steady_clock::now();
  std::vector<Shape> shapes;
  shapes.reserve(rules.size());
  for (const KtAclRule &rule : rules) shapes.push_back(shape_of(rule));

  struct Plan {
    bool split;
    std::array<uint8_t, kTrees> quota;
  };
  static const Plan kPlans[] = {{true, {1, 2}}, {true, {2, 1}}, {false, {3, 0}}};
  static const double kWeights[] = {2.0, 8.0};

  Compiled best;
  unsigned best_peak = ~0u;
  std::string first_reason;
  // When no plan fits, the plans are tried again with narrower cuts deeper
  // down, then also with no charge for a largest child that shrinks slowly
  struct Pass {
    bool tapered;
    double pace;
  };
  static const Pass kPasses[] = {{false, 64.0}, {true, 64.0}, {true, 0.0}};
  for (const Pass &pass : kPasses) {
    if (&pass != &kPasses[0] && best.fits) break;
    for (const Plan &plan : kPlans) {
      std::array<std::vector<uint32_t>, kTrees> orders;
      std::vector<uint8_t> tree_of(rules.size(), 0);
      for (uint32_t i = 0; i < rules.size(); ++i) {
        tree_of[i] = uint8_t(plan.split ? preferred_tree(rules[i]) : 0);
        orders[tree_of[i]].push_back(i);
      }
      for (double weight : kWeights) {
        Compiled attempt;
        attempt.quota = plan.quota;
        attempt.tree_of = tree_of;
        bool built = true;
        for (unsigned t = 0; t < kTrees && built; ++t) {
          BuildOptions build;
          build.quota = plan.quota[t];
          build.weight = weight;
          build.tapered = pass.tapered;
          build.pace = pass.pace;
          built = build_tree(shapes, orders[t], build, attempt.trees[t], attempt.reason);
          if (!built) attempt.reason = "T" + std::to_string(t) + " " + attempt.reason;
        }
        ++best.attempts;
        if (!built) {
          if (first_reason.empty()) first_reason = attempt.reason;
          continue;
        }
        attempt.usage = usage_of({&attempt.trees[0], &attempt.trees[1]});
        unsigned peak = 0;
        unsigned peak_level = 1;
        for (unsigned level = 1; level <= kLevels; ++level) {
          if (attempt.usage.nodes[level] > peak) {
            peak = attempt.usage.nodes[level];
            peak_level = level;
          }
        }
        attempt.fits = peak <= options.level_limit && attempt.usage.rule_slots <= options.slot_limit;
        if (!attempt.fits) {
          attempt.reason = peak > options.level_limit
                               ? "level " + std::to_string(peak_level) + " nodes: " + std::to_string(peak) + " of "
                                     + std::to_string(options.level_limit)
                               : "rule slots: " + std::to_string(attempt.usage.rule_slots) + " of "
                                     + std::to_string(options.slot_limit);
        }
        const unsigned rank = attempt.fits ? peak : peak + kNodes * 4;
        if (rank < best_peak) {
          const unsigned attempts = best.attempts;
          best = std::move(attempt);
          best.attempts = attempts;
          best_peak = rank;
        }
      }
      if (best.fits && best_peak <= kNodes / 4) break;
    }
  }
  if (best_peak == ~0u) best.reason = first_reason;
  best.seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  return best;
}

}  // namespace kt_acl
