#include "ka_build.h"

#include <algorithm>
#include <stdexcept>

namespace ka::build {

namespace {

constexpr unsigned kSourcePortChunk = 1;
constexpr unsigned kDestinationPortChunk = 2;
constexpr unsigned kSourceChunk = 3;
constexpr unsigned kDestinationChunk = 11;
constexpr unsigned kChunkBits = 16;
constexpr unsigned kNarrowCut = 2;  // chunk bits of a cut where few rules remain

// Keys that reach a node: fixed bits of each address, and a top-bit prefix
// of each L4 port
struct Region {
  std::array<Address, 2> mask;   // source, destination
  std::array<Address, 2> value;
  std::array<unsigned, 2> port_length{};  // source, destination port
  std::array<uint16_t, 2> port_value{};
  uint16_t head_mask = 0;  // fixed bits of chunk 0
  uint16_t head_value = 0;
};

// Fields of chunk 0
struct HeadField {
  unsigned shift;
  unsigned width;
};
constexpr HeadField kProto{0, 8};
constexpr HeadField kPort{8, 2};
constexpr HeadField kVersion{10, 1};
constexpr HeadField kState{11, 2};

unsigned head_bits(uint16_t word, const HeadField &field) { return (word >> field.shift) & ((1u << field.width) - 1); }

// Values of a small field that the region still allows, as a bit set
unsigned allowed(const Region &region, const HeadField &field, unsigned values) {
  const unsigned mask = head_bits(region.head_mask, field);
  const unsigned value = head_bits(region.head_value, field);
  unsigned set = 0;
  for (unsigned v = 0; v < values; ++v)
    if ((v & mask) == (value & mask)) set |= 1u << v;
  return set;
}

bool proto_overlaps(const Rule &rule, const Region &region) {
  const unsigned mask = head_bits(region.head_mask, kProto);
  return rule.any_protocol || (rule.protocol & mask) == (head_bits(region.head_value, kProto) & mask);
}

Address rule_mask(const Rule &rule, unsigned which) {
  return prefix_mask(std::min(128u, unsigned(which ? rule.destination_length : rule.source_length)));
}

Address rule_value(const Rule &rule, unsigned which) {
  return (which ? rule.destination : rule.source) & rule_mask(rule, which);
}

uint16_t port_low(const Region &region, unsigned which) { return region.port_value[which]; }

uint16_t port_high(const Region &region, unsigned which) {
  return uint16_t(region.port_value[which] | (0xFFFFu >> region.port_length[which]));
}

// An IPv4 key has zeros above bit 31 of both addresses, so once the region
// fixes the version to IPv4 those bits count as fixed
Region effective(const Region &region) {
  Region result = region;
  if (allowed(region, kVersion, 2) == 1) {
    const Address high = prefix_mask(96);
    for (unsigned which = 0; which < 2; ++which) {
      result.mask[which] = result.mask[which] | high;
      result.value[which] = result.value[which] & ~high;
    }
  }
  return result;
}

bool overlaps(const Rule &rule, const Region &given) {
  const Region region = effective(given);
  if (!(rule.versions & allowed(region, kVersion, 2)) || !(rule.port_mask & allowed(region, kPort, 4)) ||
      !(rule.l4_states & allowed(region, kState, 3)) || !proto_overlaps(rule, region))
    return false;
  for (unsigned which = 0; which < 2; ++which) {
    const Address both = rule_mask(rule, which) & region.mask[which];
    if ((rule_value(rule, which) & both) != (region.value[which] & both)) return false;
    const uint16_t low = which ? rule.destination_port_low : rule.source_port_low;
    const uint16_t high = which ? rule.destination_port_high : rule.source_port_high;
    if (!ranges_full(rule) && (high < port_low(region, which) || low > port_high(region, which))) return false;
  }
  return true;
}

// Matches every key of the region, so later rules there are never first
bool covers(const Rule &rule, const Region &given) {
  const Region region = effective(given);
  for (unsigned which = 0; which < 2; ++which) {
    const Address mask = rule_mask(rule, which);
    if ((mask & region.mask[which]) != mask) return false;
  }
  const unsigned versions = allowed(region, kVersion, 2);
  const unsigned ports = allowed(region, kPort, 4);
  const unsigned states = allowed(region, kState, 3);
  const bool proto = rule.any_protocol || (head_bits(region.head_mask, kProto) == 0xFF &&
                                        head_bits(region.head_value, kProto) == rule.protocol);
  return (rule.versions & versions) == versions && (rule.port_mask & ports) == ports &&
         (rule.l4_states & states) == states && proto && ranges_full(rule);
}

int highest_bit(const Address &bits) {
  if (bits.high) return 64 + 63 - __builtin_clzll(bits.high);
  if (bits.low) return 63 - __builtin_clzll(bits.low);
  return -1;
}

// A cut: key chunk bits [shift + width - 1 : shift]
struct Cut {
  bool found = false;
  unsigned dimension = 0;  // 0, 1 addresses; 2, 3 ports; 4 chunk 0
  unsigned chunk = 0;
  unsigned shift = 0;
  unsigned width = 0;
  int top = -1;  // address bit, or port bit
};

class Compiler {
 public:
  struct Failure {
    std::string reason;
  };

  Compiler(const RuleList &rules, const Options &options, Built &built)
      : rules_(rules), options_(options), built_(built) {
    next_.fill(options.arena * (kNodes / 2));
  }

  // Node for the region holding `members` (indices into the list, in order)
  Node node(const Region &region, const std::vector<size_t> &members, unsigned level, unsigned tree) {
    std::vector<size_t> inside;
    for (size_t index : members) {
      if (!overlaps(rules_[index], region)) continue;
      inside.push_back(index);
      if (covers(rules_[index], region)) break;
    }
    if (inside.size() <= options_.quota[tree]) return leaf(inside);
    if (level + 1 > kLevels) throw Failure{"deeper than level 7"};

    const Cut cut = choose(region, inside, spread_width(inside.size(), options_.quota[tree]));
    if (!cut.found) throw Failure{"rules that no cut separates"};
    Node inner;
    inner.leaf = false;
    inner.chunk = uint8_t(cut.chunk);
    inner.width = uint8_t(cut.width);
    inner.shift = uint8_t(cut.shift);
    inner.base = uint16_t(allocate(level + 1, 1u << cut.width));
    for (unsigned bits = 0; bits < (1u << cut.width); ++bits) {
      Region child = region;
      if (cut.dimension < 2) {
        const unsigned low = unsigned(cut.top) + 1 - cut.width;
        Address field;
        if (low >= 64)
          field.high = uint64_t(bits) << (low - 64);
        else
          field.low = uint64_t(bits) << low;
        const Address window = prefix_mask(128 - low) & ~prefix_mask(127 - unsigned(cut.top));
        child.mask[cut.dimension] = child.mask[cut.dimension] | window;
        child.value[cut.dimension] = (child.value[cut.dimension] & ~window) | field;
      } else if (cut.dimension == 4) {
        const uint16_t window = uint16_t(((1u << cut.width) - 1) << cut.shift);
        child.head_mask = uint16_t(child.head_mask | window);
        child.head_value = uint16_t((child.head_value & ~window) | bits << cut.shift);
      } else {
        const unsigned which = cut.dimension - 2;
        child.port_value[which] = uint16_t(child.port_value[which] | bits << cut.shift);
        child.port_length[which] += cut.width;
      }
      const Node below = node(child, inside, level + 1, tree);
      built_.nodes.push_back({level + 1, inner.base + bits, below});
      built_.depth = std::max(built_.depth, level + 1);
    }
    return inner;
  }

 private:
  // The highest address bit on which the rules disagree, else the highest
  // that some rules fix and others leave open, else a port range edge
  // Bits enough for the rules to spread over the children at the quota
  unsigned spread_width(size_t count, unsigned quota) const {
    unsigned width = std::min(options_.max_width, kNarrowCut);
    while (width < options_.max_width && (size_t(std::max(1u, quota)) << width) < count) ++width;
    return width;
  }

  // Cuts in this order: address bits the rules disagree on, chunk 0 fields
  // they disagree on, address bits some rules fix and others leave open,
  // port range ends inside the region, chunk 0 fields they all fix alike,
  // then address bits they all fix alike, so that a covering rule appears
  Cut choose(const Region &given, const std::vector<size_t> &inside, unsigned wanted) const {
    const Region region = effective(given);
    std::array<Address, 2> disagree;
    std::array<Address, 2> partial;
    std::array<Address, 2> fixed;
    for (unsigned which = 0; which < 2; ++which) {
      Address ones;
      Address zeros;
      Address all = ~Address{};
      for (size_t index : inside) {
        const Rule &rule = rules_[index];
        const Address open = rule_mask(rule, which) & ~region.mask[which];
        ones = ones | (open & rule_value(rule, which));
        zeros = zeros | (open & ~rule_value(rule, which));
        all = all & rule_mask(rule, which);
      }
      disagree[which] = ones & zeros;
      partial[which] = (ones | zeros) & ~all & ~region.mask[which];
      fixed[which] = (ones | zeros) & ~region.mask[which];
    }

    Cut cut = address_cut(disagree, wanted);
    if (!cut.found) cut = head_cut(region, inside, wanted, true);
    if (!cut.found) cut = cover_cut(region, rules_[inside.front()]);
    if (!cut.found) cut = address_cut(partial, wanted);
    if (!cut.found) cut = port_cut(region, inside, wanted);
    if (!cut.found) cut = head_cut(region, inside, wanted, false);
    // Every bit of a covering rule must be fixed, so these cuts go wide
    if (!cut.found) cut = address_cut(fixed, options_.max_width);
    return cut;
  }

  // Fixes what the first rule of the region leaves open, so that it covers
  // the region and the rules behind it drop out. A rule with a port range
  // never covers.
  Cut cover_cut(const Region &region, const Rule &first) const {
    Cut cut;
    if (!ranges_full(first)) return cut;
    // Chunk 0 first: once the version is fixed to IPv4, the address bits
    // above bit 31 count as fixed
    const struct {
      HeadField field;
      bool fixes;
    } fields[] = {{kVersion, (first.versions & 3) != 3},
                  {kState, (first.l4_states & kL4Any) != kL4Any},
                  {kPort, (first.port_mask & kPortsAny) != kPortsAny},
                  {kProto, !first.any_protocol}};
    for (const auto &entry : fields) {
      const unsigned free_bits = ~head_bits(region.head_mask, entry.field) & ((1u << entry.field.width) - 1);
      if (!entry.fixes || !free_bits) continue;
      const unsigned top = entry.field.shift + 31 - unsigned(__builtin_clz(free_bits));
      cut.found = true;
      cut.dimension = 4;
      cut.chunk = 0;
      cut.width = std::min(options_.max_width, top - entry.field.shift + 1);
      cut.shift = top + 1 - cut.width;
      return cut;
    }
    std::array<Address, 2> open;
    for (unsigned which = 0; which < 2; ++which) open[which] = rule_mask(first, which) & ~region.mask[which];
    return address_cut(open, options_.max_width);
  }

  // From the highest of the bits, in the address with the higher one
  static Cut address_cut(const std::array<Address, 2> &bits, unsigned wanted) {
    Cut cut;
    for (unsigned which = 0; which < 2; ++which) {
      const int top = highest_bit(bits[which]);
      if (top < 0 || top <= cut.top) continue;
      const unsigned in_chunk = unsigned(top) % kChunkBits;
      cut.found = true;
      cut.dimension = which;
      cut.top = top;
      cut.chunk = (which ? kDestinationChunk : kSourceChunk) + (127 - unsigned(top)) / kChunkBits;
      cut.width = std::min(wanted, in_chunk + 1);
      cut.shift = in_chunk + 1 - cut.width;
    }
    return cut;
  }

  // A chunk 0 field that the region leaves open and the rules constrain:
  // differently when `differ`, else alike
  Cut head_cut(const Region &region, const std::vector<size_t> &inside, unsigned wanted, bool differ) const {
    Cut cut;
    size_t most = 0;
    for (const HeadField &field : {kVersion, kState, kPort, kProto}) {
      const unsigned open = ~head_bits(region.head_mask, field) & ((1u << field.width) - 1);
      if (!open) continue;
      std::vector<int> kinds;
      size_t constrained = 0;
      for (size_t index : inside) {
        const Rule &rule = rules_[index];
        int kind = -1;  // no constraint
        if (field.shift == kVersion.shift && (rule.versions & 3) != 3) kind = rule.versions & 3;
        if (field.shift == kState.shift && (rule.l4_states & kL4Any) != kL4Any) kind = rule.l4_states & kL4Any;
        if (field.shift == kPort.shift && (rule.port_mask & kPortsAny) != kPortsAny) kind = rule.port_mask & kPortsAny;
        if (field.shift == kProto.shift && !rule.any_protocol) kind = rule.protocol;
        constrained += kind >= 0;
        if (std::find(kinds.begin(), kinds.end(), kind) == kinds.end()) kinds.push_back(kind);
      }
      if (constrained == 0 || (differ ? kinds.size() < 2 : kinds.size() != 1) || constrained <= most) continue;
      most = constrained;
      const unsigned top = field.shift + 31 - unsigned(__builtin_clz(open));
      cut.found = true;
      cut.dimension = 4;
      cut.chunk = 0;
      cut.width = std::min(wanted, top - field.shift + 1);
      cut.shift = top + 1 - cut.width;
    }
    return cut;
  }

  // Port ranges with an end inside the region's interval
  Cut port_cut(const Region &region, const std::vector<size_t> &inside, unsigned wanted) const {
    Cut cut;
    for (unsigned which = 0; which < 2; ++which) {
      if (region.port_length[which] >= kChunkBits) continue;
      const uint16_t low = port_low(region, which);
      const uint16_t high = port_high(region, which);
      bool edge = false;
      for (size_t index : inside) {
        const Rule &rule = rules_[index];
        if (ranges_full(rule)) continue;
        const uint16_t rule_low = which ? rule.destination_port_low : rule.source_port_low;
        const uint16_t rule_high = which ? rule.destination_port_high : rule.source_port_high;
        edge |= (rule_low > low && rule_low <= high) || (rule_high >= low && rule_high < high);
      }
      if (!edge) continue;
      const unsigned remaining = kChunkBits - region.port_length[which];
      cut.found = true;
      cut.dimension = 2 + which;
      cut.chunk = which ? kDestinationPortChunk : kSourcePortChunk;
      cut.width = std::min(wanted, remaining);
      cut.shift = remaining - cut.width;
      return cut;
    }
    return cut;
  }

  Node leaf(const std::vector<size_t> &inside) {
    Node node;
    node.leaf = true;
    node.count = uint8_t(inside.size());
    for (size_t i = 0; i < inside.size(); ++i) node.slots[i] = uint16_t(slot(inside[i]));
    return node;
  }

  unsigned slot(size_t index) {
    if (index >= kSlots / 2) throw Failure{"more rules than half the rule memory"};
    const unsigned value = options_.arena * (kSlots / 2) + unsigned(index);
    if (std::find(used_slots_.begin(), used_slots_.end(), index) == used_slots_.end()) {
      used_slots_.push_back(index);
      built_.rules.push_back({value, rules_[index]});
    }
    return value;
  }

  unsigned allocate(unsigned level, unsigned size) {
    unsigned &next = next_[level];
    next = (next + size - 1) / size * size;
    const unsigned end = (options_.arena + 1) * (kNodes / 2);
    if (next + size > end) throw Failure{"level " + std::to_string(level) + " full"};
    const unsigned base = next;
    next += size;
    return base;
  }

  const RuleList &rules_;
  const Options &options_;
  Built &built_;
  std::array<unsigned, kLevels + 1> next_{};
  std::vector<size_t> used_slots_;
};

}  // namespace

Image Built::apply(const Image &before, const Defaults &defaults) const {
  Image image = before;
  image.roots = {roots[0].word(), roots[1].word()};
  image.quota = quota;
  image.defaults = defaults;
  for (const NodeWrite &write : nodes) image.write_node(write.level, write.index, write.node);
  for (const RuleWrite &write : rules) image.rules[write.slot] = write.rule;
  return image;
}

Built compile(const RuleList &rules, const Options &options) {
  Built built;
  built.quota = options.two_trees ? options.quota : std::array<uint8_t, 2>{3, 0};
  std::array<std::vector<size_t>, 2> members;
  for (size_t i = 0; i < rules.size(); ++i) {
    const bool source_side = !options.two_trees || rules[i].source_length >= rules[i].destination_length;
    members[source_side ? 0 : 1].push_back(i);
  }
  Compiler compiler(rules, options, built);
  try {
    for (unsigned tree = 0; tree < 2; ++tree) built.roots[tree] = compiler.node(Region{}, members[tree], 0, tree);
    built.fits = true;
  } catch (const Compiler::Failure &failure) {
    built.reason = failure.reason;
  }
  return built;
}

Built root_leaf(const RuleList &rules, unsigned first_slot) {
  if (rules.size() > 3) throw std::invalid_argument("a root leaf holds three rules at most");
  Built built;
  built.fits = true;
  built.quota = {3, 0};
  built.roots[0].count = uint8_t(rules.size());
  for (size_t i = 0; i < rules.size(); ++i) {
    built.roots[0].slots[i] = uint16_t(first_slot + i);
    built.rules.push_back({unsigned(first_slot + i), rules[i]});
  }
  return built;
}

}  // namespace ka::build
