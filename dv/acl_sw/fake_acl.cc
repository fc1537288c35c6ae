#include "fake_acl.h"

#include "kt_acl_regs.h"

namespace {

constexpr unsigned kLevels = 7;
constexpr unsigned kRows = 2048;
constexpr uint64_t kEmptyLeaf = 1ull << 38;

uint64_t bits_of(uint64_t word, unsigned lsb, unsigned width) { return (word >> lsb) & ((1ull << width) - 1); }

// Row bits [lsb + width - 1 : lsb] of a rule row held as 14 words
uint32_t rule_bits(const std::array<uint32_t, 14> &words, unsigned lsb, unsigned width)
{
  uint32_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = lsb + i;
    value |= ((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

bool address_bit(const ka::Address &address, unsigned bit)
{
  return bit >= 64 ? (address.high >> (bit - 64)) & 1 : (address.low >> bit) & 1;
}

bool prefix_matches(const std::array<uint32_t, 14> &row, unsigned value_lsb, unsigned length, const ka::Address &key)
{
  if (length > 128) length = 128;
  for (unsigned i = 0; i < length; ++i) {
    const unsigned bit = 127 - i;
    if (rule_bits(row, value_lsb + bit, 1) != unsigned(address_bit(key, bit))) return false;
  }
  return true;
}

// The match rule of the specification, on a rule row as written
bool row_matches(const std::array<uint32_t, 14> &row, const ka::Key &key)
{
  const unsigned versions = rule_bits(row, 352, 2);
  if (!((versions >> (key.ipv6 ? 1 : 0)) & 1)) return false;
  if (!prefix_matches(row, 0, rule_bits(row, 256, 8), key.saddr)) return false;
  if (!prefix_matches(row, 128, rule_bits(row, 264, 8), key.daddr)) return false;
  if (!rule_bits(row, 344, 1) && rule_bits(row, 336, 8) != key.proto) return false;
  const unsigned sport_low = rule_bits(row, 272, 16);
  const unsigned sport_high = rule_bits(row, 288, 16);
  const unsigned dport_low = rule_bits(row, 304, 16);
  const unsigned dport_high = rule_bits(row, 320, 16);
  if (key.sport < sport_low || key.sport > sport_high || key.dport < dport_low || key.dport > dport_high) return false;
  const bool full = sport_low == 0 && sport_high == 0xFFFF && dport_low == 0 && dport_high == 0xFFFF;
  if (!full && key.l4 != ka::L4State::present) return false;
  if (!((rule_bits(row, 345, 4) >> key.port) & 1)) return false;
  return (rule_bits(row, 349, 3) >> unsigned(key.l4)) & 1;
}

bool inner_legal(uint64_t word, unsigned level)
{
  const unsigned base = unsigned(bits_of(word, 0, 11));
  const unsigned width = unsigned(bits_of(word, 12, 4));
  const unsigned shift = unsigned(bits_of(word, 16, 4));
  const unsigned chunk = unsigned(bits_of(word, 20, 5));
  return level < kLevels && chunk <= 18 && width >= 1 && width <= 11 && shift + width <= 16
         && (base & ((1u << width) - 1)) == 0;
}

}  // namespace

void FakeAcl::violation(const std::string &text)
{
  if (violations_.size() < 100) violations_.push_back(text);
}

void FakeAcl::reset()
{
  ctrl_ = quota_ = 0;
  actions_ = {};
  root_lo_staged_[0] = root_lo_staged_[1] = 0;
  root_shadow_ = {kEmptyLeaf, kEmptyLeaf};
  node_index_ = KA_NODE_INDEX_RESET;
  node_lo_ = node_hi_ = 0;
  rule_slot_ = 0;
  rule_words_ = {};
  roots_ = {kEmptyLeaf, kEmptyLeaf};
  committed_quota_ = {};
  committed_defaults_ = {};
  generation_ = 0;
  programmed_ = false;
  live_nodes_.clear();
  live_slots_.clear();
  old_nodes_.clear();
  old_slots_.clear();
  old_live_left_ = 0;
  reset_countdown_ = -1;

  // Contents survive, but some rows are left scrambled as if a write was cut
  if (nodes_.empty()) {
    nodes_.assign(kLevels + 1, std::vector<uint64_t>(kRows, 0));
    rules_.assign(kRows, {});
  }
  node_written_.assign(kLevels + 1, std::vector<bool>(kRows, false));
  rule_written_.assign(kRows, false);
  for (unsigned level = 1; level <= kLevels; ++level)
    for (unsigned index = 0; index < kRows; ++index)
      if (rng_() % 8 == 0) nodes_[level][index] = rng_() & ((1ull << 39) - 1);
  for (unsigned slot = 0; slot < kRows; ++slot)
    if (rng_() % 8 == 0)
      for (uint32_t &word : rules_[slot]) word = uint32_t(rng_());
}

uint32_t FakeAcl::read32(uint32_t offset)
{
  switch (offset) {
    case KA_REG_ID:
      return KA_ID_VALUE;
    case KA_REG_CTRL:
      return ctrl_;
    case KA_REG_STATUS: {
      ++status_reads_;
      uint32_t status = programmed_ ? KA_STATUS_PROGRAMMED : 0;
      status |= uint32_t(generation_) << KA_STATUS_GENERATION_SHIFT;
      if (old_live_left_) {
        --old_live_left_;
        ++old_live_seen_;
        status |= KA_STATUS_OLD_LIVE;
      } else {
        old_nodes_.clear();
        old_slots_.clear();
      }
      return status;
    }
    case KA_REG_QUOTA:
      return quota_;
    case KA_REG_MISS_ACTION:
      return actions_[0];
    case KA_REG_NON_IP_ACTION:
      return actions_[1];
    case KA_REG_UNPARSED_ACTION:
      return actions_[2];
    case KA_REG_NODE_INDEX:
      return node_index_;
    case KA_REG_NODE_LO:
      return node_lo_;
    case KA_REG_NODE_HI:
      return node_hi_;
    case KA_REG_RULE_SLOT:
      return rule_slot_;
    default:
      break;
  }
  for (unsigned t = 0; t < 2; ++t) {
    if (offset == KA_REG_ROOT_LO(t)) return root_lo_staged_[t];
    if (offset == KA_REG_ROOT_HI(t)) return uint32_t(root_shadow_[t] >> 32);
  }
  if (offset >= KA_REG_RULE_WORD(0) && offset <= KA_REG_RULE_WORD(13)) return rule_words_[(offset - KA_REG_RULE_WORD(0)) / 4];
  return 0;
}

bool FakeAcl::write32(uint32_t offset, uint32_t value)
{
  ++writes_;
  if (reset_countdown_ >= 0 && reset_countdown_-- == 0) reset();

  switch (offset) {
    case KA_REG_CTRL:
      ctrl_ = value & 1;
      return false;
    case KA_REG_COMMIT:
      if (value & KA_COMMIT_GO) commit();
      return false;
    case KA_REG_QUOTA:
      if (((value & 3) + ((value >> 2) & 3)) > 3) return true;
      quota_ = value & 0xF;
      return false;
    case KA_REG_MISS_ACTION:
      actions_[0] = value & 0xFF;
      return false;
    case KA_REG_NON_IP_ACTION:
      actions_[1] = value & 0xFF;
      return false;
    case KA_REG_UNPARSED_ACTION:
      actions_[2] = value & 0xFF;
      return false;
    case KA_REG_NODE_INDEX: {
      const unsigned level = (value >> 16) & 7;
      if (level == 0 || (value & 0xFFFF) >= kRows) return true;
      node_index_ = value & 0x7FFFF;
      return false;
    }
    case KA_REG_NODE_LO:
      node_lo_ = value;
      return false;
    case KA_REG_NODE_HI: {
      const unsigned level = (node_index_ >> 16) & 7;
      const unsigned index = node_index_ & 0xFFFF;
      const uint64_t word = (uint64_t(value & 0x7F) << 32) | node_lo_;
      if (!bits_of(word, 38, 1) && !inner_legal(word, level)) return true;
      node_hi_ = value & 0x7F;
      if (live_nodes_.count({level, index}))
        violation("node row " + std::to_string(level) + "/" + std::to_string(index) + " written while live");
      if (old_nodes_.count({level, index}))
        violation("node row " + std::to_string(level) + "/" + std::to_string(index)
                  + " written before OLD_LIVE read clear");
      nodes_[level][index] = word;
      node_written_[level][index] = true;
      return false;
    }
    case KA_REG_RULE_SLOT:
      if (value >= kRows) return true;
      rule_slot_ = value;
      return false;
    default:
      break;
  }
  for (unsigned t = 0; t < 2; ++t) {
    if (offset == KA_REG_ROOT_LO(t)) {
      root_lo_staged_[t] = value;
      return false;
    }
    if (offset == KA_REG_ROOT_HI(t)) {
      const uint64_t word = (uint64_t(value & 0x7F) << 32) | root_lo_staged_[t];
      if (!bits_of(word, 38, 1) && !inner_legal(word, 0)) return true;
      root_shadow_[t] = word;
      return false;
    }
  }
  if (offset >= KA_REG_RULE_WORD(0) && offset <= KA_REG_RULE_WORD(13)) {
    const unsigned word = (offset - KA_REG_RULE_WORD(0)) / 4;
    std::array<uint32_t, 14> staged = rule_words_;
    staged[word] = word == 13 ? value & 0x1FFF : value;
    if (word == 13) {
      if (rule_bits(staged, 256, 8) > 128 || rule_bits(staged, 264, 8) > 128) return true;
      if (live_slots_.count(rule_slot_)) violation("rule slot " + std::to_string(rule_slot_) + " written while live");
      if (old_slots_.count(rule_slot_))
        violation("rule slot " + std::to_string(rule_slot_) + " written before OLD_LIVE read clear");
      rules_[rule_slot_] = staged;
      rule_written_[rule_slot_] = true;
    }
    rule_words_ = staged;
    return false;
  }
  return true;  // ID, STATUS and unmapped offsets
}

// The commit waits for OLD_LIVE, so the program before the one it retires
// is gone by then
void FakeAcl::commit()
{
  std::set<NodeRef> nodes;
  std::set<unsigned> slots;
  committed_quota_ = {quota_ & 3, (quota_ >> 2) & 3};
  for (unsigned t = 0; t < 2; ++t) reach(root_shadow_[t], 0, t, nodes, slots);
  roots_ = root_shadow_;
  for (unsigned i = 0; i < 3; ++i) committed_defaults_[i] = uint8_t(actions_[i]);
  old_nodes_ = std::move(live_nodes_);
  old_slots_ = std::move(live_slots_);
  live_nodes_ = std::move(nodes);
  live_slots_ = std::move(slots);
  old_live_left_ = old_live_limit_ ? unsigned(rng_() % (old_live_limit_ + 1)) : 0;
  ++generation_;
  ++commits_;
  programmed_ = true;
}

void FakeAcl::reach(uint64_t word, unsigned level, unsigned tree, std::set<NodeRef> &nodes, std::set<unsigned> &slots)
{
  if (bits_of(word, 38, 1)) {
    const unsigned count = unsigned(bits_of(word, 33, 2));
    if (count > committed_quota_[tree]) violation("commit reaches a leaf above its tree's quota");
    for (unsigned i = 0; i < count; ++i) {
      const unsigned slot = unsigned(bits_of(word, 11 * i, 11));
      if (!rule_written_[slot]) violation("commit reaches rule slot " + std::to_string(slot) + " not written since reset");
      slots.insert(slot);
    }
    return;
  }
  if (!inner_legal(word, level)) {
    violation("commit reaches an illegal node at level " + std::to_string(level));
    return;
  }
  const unsigned base = unsigned(bits_of(word, 0, 11));
  const unsigned width = unsigned(bits_of(word, 12, 4));
  for (unsigned j = 0; j < (1u << width); ++j) {
    const NodeRef child{level + 1, base | j};
    if (!node_written_[child.first][child.second]) {
      violation("commit reaches node row " + std::to_string(child.first) + "/" + std::to_string(child.second)
                + " not written since reset");
      continue;
    }
    if (!nodes.insert(child).second) continue;
    reach(nodes_[child.first][child.second], child.first, tree, nodes, slots);
  }
}

// WALK OF THE COMMITTED PROGRAM
std::optional<FakeAcl::Hit> FakeAcl::lookup(const ka::Key &key, bool &error) const
{
  const auto chunks = key.chunks();
  std::vector<unsigned> candidates;
  error = false;
  for (unsigned t = 0; t < 2; ++t) {
    uint64_t word = roots_[t];
    unsigned level = 0;
    while (true) {
      if (bits_of(word, 38, 1)) {
        const unsigned count = unsigned(bits_of(word, 33, 2));
        if (count > committed_quota_[t]) {
          error = true;
          break;
        }
        for (unsigned i = 0; i < count; ++i) candidates.push_back(unsigned(bits_of(word, 11 * i, 11)));
        break;
      }
      if (!inner_legal(word, level)) {
        error = true;
        break;
      }
      const unsigned base = unsigned(bits_of(word, 0, 11));
      const unsigned width = unsigned(bits_of(word, 12, 4));
      const unsigned shift = unsigned(bits_of(word, 16, 4));
      const unsigned chunk = unsigned(bits_of(word, 20, 5));
      const unsigned index = base | ((chunks[chunk] >> shift) & ((1u << width) - 1));
      ++level;
      word = nodes_[level][index];
    }
  }

  std::optional<Hit> best;
  for (unsigned slot : candidates) {
    const auto &row = rules_[slot];
    if (!row_matches(row, key)) continue;
    const uint16_t priority = uint16_t(rule_bits(row, 354, 16));
    if (best && best->priority <= priority) continue;
    best = Hit{priority, uint16_t(rule_bits(row, 370, 16)), uint8_t(rule_bits(row, 386, 8))};
  }
  return best;
}
