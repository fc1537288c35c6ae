#include "ka_model.h"

namespace ka {

namespace {

constexpr unsigned kChunkLimit = 18;
constexpr unsigned kWidthLimit = 11;
constexpr unsigned kChunkBits = 16;
constexpr unsigned kLeafBit = 38;

// Bit fields of a row held as 32-bit words, bit 0 in word 0
template <size_t N>
void put(std::array<uint32_t, N> &words, unsigned low, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = low + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

template <size_t N>
uint64_t get(const std::array<uint32_t, N> &words, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = low + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <size_t N>
void put_address(std::array<uint32_t, N> &words, unsigned low, const Address &address) {
  put(words, low, 64, address.low);
  put(words, low + 64, 64, address.high);
}

template <size_t N>
Address get_address(const std::array<uint32_t, N> &words, unsigned low) {
  return {get(words, low + 64, 64), get(words, low, 64)};
}

uint64_t field(uint64_t word, unsigned low, unsigned width) { return (word >> low) & ((1ull << width) - 1); }

}  // namespace

// RULE ROW
std::array<uint32_t, kRuleWords> rule_words(const Rule &rule) {
  std::array<uint32_t, kRuleWords> words{};
  put_address(words, 0, rule.source);
  put_address(words, 128, rule.destination);
  put(words, 256, 8, rule.source_length);
  put(words, 264, 8, rule.destination_length);
  put(words, 272, 16, rule.source_port_low);
  put(words, 288, 16, rule.source_port_high);
  put(words, 304, 16, rule.destination_port_low);
  put(words, 320, 16, rule.destination_port_high);
  put(words, 336, 8, rule.protocol);
  put(words, 344, 1, rule.any_protocol);
  put(words, 345, 4, rule.port_mask);
  put(words, 349, 3, rule.l4_states);
  put(words, 352, 2, rule.versions);
  put(words, 354, 16, rule.priority);
  put(words, 370, 16, rule.rule_id);
  put(words, 386, 8, rule.action);
  return words;
}

Rule rule_from_words(const std::array<uint32_t, kRuleWords> &words) {
  Rule rule;
  rule.source = get_address(words, 0);
  rule.destination = get_address(words, 128);
  rule.source_length = uint8_t(get(words, 256, 8));
  rule.destination_length = uint8_t(get(words, 264, 8));
  rule.source_port_low = uint16_t(get(words, 272, 16));
  rule.source_port_high = uint16_t(get(words, 288, 16));
  rule.destination_port_low = uint16_t(get(words, 304, 16));
  rule.destination_port_high = uint16_t(get(words, 320, 16));
  rule.protocol = uint8_t(get(words, 336, 8));
  rule.any_protocol = get(words, 344, 1);
  rule.port_mask = uint8_t(get(words, 345, 4));
  rule.l4_states = uint8_t(get(words, 349, 3));
  rule.versions = uint8_t(get(words, 352, 2));
  rule.priority = uint16_t(get(words, 354, 16));
  rule.rule_id = uint16_t(get(words, 370, 16));
  rule.action = uint8_t(get(words, 386, 8));
  return rule;
}

// NODE ROW
uint64_t Node::word() const {
  if (leaf) {
    return uint64_t(1) << kLeafBit | uint64_t(count & 3) << 33 | uint64_t(slots[2] & 0x7FF) << 22 |
           uint64_t(slots[1] & 0x7FF) << 11 | (slots[0] & 0x7FF);
  }
  return uint64_t(chunk & 0x1F) << 20 | uint64_t(shift & 0xF) << 16 | uint64_t(width & 0xF) << 12 | (base & 0x7FF);
}

Node Node::from_word(uint64_t word) {
  Node node;
  node.leaf = field(word, kLeafBit, 1);
  if (node.leaf) {
    node.count = uint8_t(field(word, 33, 2));
    node.slots = {uint16_t(field(word, 0, 11)), uint16_t(field(word, 11, 11)), uint16_t(field(word, 22, 11))};
  } else {
    node.base = uint16_t(field(word, 0, 11));
    node.width = uint8_t(field(word, 12, 4));
    node.shift = uint8_t(field(word, 16, 4));
    node.chunk = uint8_t(field(word, 20, 5));
  }
  return node;
}

bool Node::legal_inner(unsigned level) const {
  return !leaf && level < kLevels && chunk <= kChunkLimit && width >= 1 && width <= kWidthLimit &&
         shift + width <= kChunkBits && (base & ((1u << width) - 1)) == 0;
}

// CANDIDATE WALK
Image::Image() : nodes(kLevels + 1, std::vector<int64_t>(kNodes, -1)), rules(kSlots) {
  roots = {Node{}.word(), Node{}.word()};
}

std::optional<Verdict> walk_lookup(const Image &image, const Key &key) {
  Program defaults;
  defaults.defaults = image.defaults;
  if (key.kind != FrameKind::ip) return lookup(defaults, key);

  const auto chunks = key.chunks();
  bool error = false;
  std::vector<const Rule *> candidates;
  for (unsigned tree = 0; tree < 2; ++tree) {
    Node node = Node::from_word(image.roots[tree]);
    unsigned level = 0;
    while (!node.leaf) {
      if (!node.legal_inner(level)) {
        error = true;
        break;
      }
      const unsigned bits = (chunks[node.chunk] >> node.shift) & ((1u << node.width) - 1);
      const int64_t word = image.nodes[level + 1][node.base | bits];
      if (word < 0) return std::nullopt;
      node = Node::from_word(uint64_t(word));
      ++level;
    }
    if (!node.leaf) continue;
    if (node.count > image.quota[tree]) {
      error = true;
      continue;
    }
    for (unsigned i = 0; i < node.count; ++i) {
      const std::optional<Rule> &rule = image.rules[node.slots[i]];
      if (!rule) return std::nullopt;
      candidates.push_back(&*rule);
    }
  }

  // Lowest priority wins, the earlier candidate on a tie
  const Rule *best = nullptr;
  for (const Rule *rule : candidates)
    if (rule_matches(*rule, key) && (!best || rule->priority < best->priority)) best = rule;
  Program single = defaults;
  if (best) single.rules = {*best};
  Verdict verdict = lookup(single, key);
  verdict.node_error = error;
  return verdict;
}

}  // namespace ka
