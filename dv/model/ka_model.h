#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <string>
#include <vector>

#include "kt_acl_rule.h"

namespace ka {

// KEY
constexpr unsigned kChunks = 19;
constexpr unsigned kExtLimit = 56;  // bytes of IPv6 extension headers walked

enum class L4State : uint8_t { present = 0, absent = 1, unknown = 2 };
enum class FrameKind : uint8_t { ip = 0, non_ip = 1, unparsed = 2 };

// 128-bit address, IPv4 in the low 32 bits
struct Address {
  uint64_t high = 0;
  uint64_t low = 0;

  Address() = default;
  Address(uint64_t high_bits, uint64_t low_bits) : high(high_bits), low(low_bits) {}
  Address(const KtAclAddr &address) : high(address.high), low(address.low) {}  // NOLINT: implicit on purpose
  operator KtAclAddr() const { return KtAclAddr{high, low}; }

  static Address ipv4(uint32_t value) { return {0, value}; }
  static Address from_bytes(const uint8_t *bytes);  // 16 bytes, network order
  bool operator==(const Address &other) const { return high == other.high && low == other.low; }
  bool operator!=(const Address &other) const { return !(*this == other); }
  bool operator<(const Address &other) const {
    return high != other.high ? high < other.high : low < other.low;
  }
  Address plus(uint64_t value) const;   // wraps at 2^128
  Address minus(uint64_t value) const;  // wraps at 2^128
  uint16_t chunk(unsigned index) const;  // 0 is bits 127:112
  std::string text() const;
};

// Top `length` bits of ones
Address prefix_mask(unsigned length);
Address operator&(const Address &a, const Address &b);
Address operator|(const Address &a, const Address &b);
Address operator~(const Address &a);

struct Key {
  FrameKind kind = FrameKind::non_ip;
  uint8_t port = 0;
  bool ipv6 = false;
  L4State l4 = L4State::present;
  uint8_t proto = 0;
  uint16_t sport = 0;
  uint16_t dport = 0;
  Address saddr;
  Address daddr;

  std::array<uint16_t, kChunks> chunks() const;
  std::string text() const;
  bool operator==(const Key &other) const { return chunks() == other.chunks() && kind == other.kind; }
};

// Beat at which the key of a frame closes
size_t close_beat(const std::vector<uint8_t> &frame);

// Key of a frame from its bytes, with the first beat that has a keep fault (-1
// for none). port_mode selects the 4x25G port numbering.
Key frame_key(const std::vector<uint8_t> &frame, int keep_fault_beat, uint8_t tuser, bool port_mode);

// RULES
constexpr unsigned kVersionIpv4 = 1u << 0;
constexpr unsigned kVersionIpv6 = 1u << 1;
constexpr unsigned kL4Present = 1u << 0;
constexpr unsigned kL4Absent = 1u << 1;
constexpr unsigned kL4Unknown = 1u << 2;
constexpr unsigned kL4Any = kL4Present | kL4Absent | kL4Unknown;
constexpr unsigned kPortsAny = 0xF;

// Rules are the driver's own type, so that generated lists feed both
using Rule = KtAclRule;

bool ranges_full(const Rule &rule);
std::string rule_text(const Rule &rule);

bool prefix_match(const Address &value, unsigned length, const Address &address);
bool rule_matches(const Rule &rule, const Key &key);

// Rule list in software order. Priorities must rise along the list.
using RuleList = std::vector<Rule>;

// Index of the first rule that the key matches, or -1
int first_match(const RuleList &rules, const Key &key);
// The same by the lowest priority value, for checking the list's order
int lowest_priority_match(const RuleList &rules, const Key &key);

// Distinct priorities rising with the list, `gap` apart, and IDs from `first_id`
void number_rules(RuleList &rules, uint16_t gap, uint16_t first_id = 1);

// VERDICT
enum class Outcome : uint8_t { hit = 0, miss = 1, non_ip = 2, unparsed = 3 };

struct Defaults {
  uint8_t miss = 0;
  uint8_t non_ip = 0;
  uint8_t unparsed = 0;
};

struct Program {
  RuleList rules;
  Defaults defaults;
};

struct Verdict {
  Outcome outcome = Outcome::miss;
  uint8_t action = 0;
  uint16_t rule_id = 0;
  uint8_t generation = 0;
  bool unprogrammed = false;
  bool node_error = false;
  L4State l4 = L4State::present;  // zero for NON_IP and UNPARSED
  bool ipv6 = false;
  uint8_t port = 0;

  uint64_t pack() const;
  static Verdict unpack(uint64_t word);
  std::string text() const;
  bool operator==(const Verdict &other) const { return pack() == other.pack(); }
  bool operator!=(const Verdict &other) const { return !(*this == other); }
};

// Verdict of one key under one program, generation and flags left to the caller
Verdict lookup(const Program &program, const Key &key);

// ROWS AS SOFTWARE WRITES THEM
constexpr unsigned kRuleWords = 14;  // RULE_WORD[0..13], word 13 last
constexpr unsigned kNodes = 2048;    // per level
constexpr unsigned kSlots = 2048;
constexpr unsigned kLevels = 7;      // level memories below the roots

std::array<uint32_t, kRuleWords> rule_words(const Rule &rule);
Rule rule_from_words(const std::array<uint32_t, kRuleWords> &words);

struct Node {
  bool leaf = true;
  uint16_t base = 0;  // internal
  uint8_t width = 0;
  uint8_t shift = 0;
  uint8_t chunk = 0;
  uint8_t count = 0;  // leaf
  std::array<uint16_t, 3> slots{};

  uint64_t word() const;  // 39 bits
  static Node from_word(uint64_t word);
  // Legal as an internal node at `level` (0 for a root)
  bool legal_inner(unsigned level) const;
};

// Program as the hardware holds it: roots, quota, defaults, and the rows
// software has written. Rows never written are absent.
struct Image {
  std::array<uint64_t, 2> roots{};
  std::array<uint8_t, 2> quota{};
  Defaults defaults;
  std::vector<std::vector<int64_t>> nodes;  // [level 1..7][index], -1 never written
  std::vector<std::optional<Rule>> rules;

  Image();
  void write_node(unsigned level, unsigned index, const Node &node) {
    nodes[level][index] = int64_t(node.word());
  }
};

// Verdict of the candidate rules that the two walks reach. Returns nothing
// when a walk reaches a row or slot that was never written.
std::optional<Verdict> walk_lookup(const Image &image, const Key &key);

// GENERATIONS
// Programs by generation: the reset program, then one per COMMIT. A packet's
// verdict is checked against the program of the generation it carries, which
// must lie between the generations committed before and after its lookup.
class Generations {
 public:
  explicit Generations(const Defaults &reset_defaults = {}) { reset(reset_defaults); }

  void reset(const Defaults &reset_defaults);
  // Returns the new generation. With an image, verdicts of the generation
  // are those of the candidate walk, else those of the linear search.
  uint8_t commit(const Program &program, const std::optional<Image> &image = std::nullopt);
  uint8_t current() const { return current_; }
  bool programmed() const { return programmed_; }
  uint64_t commits() const { return commits_; }
  // Committed count, for bounds: the n-th program since reset
  uint64_t serial() const { return commits_; }

  // Expected verdict of a key looked up under generation `generation`, which
  // must be one of the programs committed from serial `earliest` to the
  // current one. Returns nothing if it is not, or if the walk of its image
  // reaches a row that was never written.
  std::optional<Verdict> expect(const Key &key, uint8_t generation, uint64_t earliest,
                                uint64_t *serial = nullptr) const;

  // Program of a serial number, for tests that look at the list
  const Program &program(uint64_t serial) const;
  // Whether that program's verdicts come from the walk of an image
  bool walks(uint64_t serial) const;

 private:
  struct Entry {
    uint64_t serial = 0;
    uint8_t generation = 0;
    bool programmed = false;
    Program program;
    std::optional<Image> image;
  };
  std::deque<Entry> history_;
  uint8_t current_ = 0;
  bool programmed_ = false;
  uint64_t commits_ = 0;
};

}  // namespace ka
