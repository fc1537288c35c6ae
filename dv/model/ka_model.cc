#include "ka_model.h"

#include <cstdio>
#include <stdexcept>

namespace ka {

namespace {

constexpr size_t kHistory = 64;  // programs kept for late verdicts

bool in_range(uint16_t value, uint16_t low, uint16_t high) { return value >= low && value <= high; }

}  // namespace

// MATCHING
bool prefix_match(const Address &value, unsigned length, const Address &address) {
  const Address mask = prefix_mask(length);
  return (value & mask) == (address & mask);
}

bool rule_matches(const Rule &rule, const Key &key) {
  if (key.kind != FrameKind::ip) return false;
  if (!(rule.versions & (key.ipv6 ? kVersionIpv6 : kVersionIpv4))) return false;
  if (!((rule.port_mask >> (key.port & 3)) & 1)) return false;
  if (!((rule.l4_states >> unsigned(key.l4)) & 1)) return false;
  if (!rule.any_protocol && rule.protocol != key.proto) return false;
  if (!prefix_match(rule.source, rule.source_length, key.saddr)) return false;
  if (!prefix_match(rule.destination, rule.destination_length, key.daddr)) return false;
  if (ranges_full(rule)) return true;
  return key.l4 == L4State::present && in_range(key.sport, rule.source_port_low, rule.source_port_high) &&
         in_range(key.dport, rule.destination_port_low, rule.destination_port_high);
}

int first_match(const RuleList &rules, const Key &key) {
  for (size_t i = 0; i < rules.size(); ++i)
    if (rule_matches(rules[i], key)) return int(i);
  return -1;
}

int lowest_priority_match(const RuleList &rules, const Key &key) {
  int best = -1;
  for (size_t i = 0; i < rules.size(); ++i)
    if (rule_matches(rules[i], key) && (best < 0 || rules[i].priority < rules[size_t(best)].priority))
      best = int(i);
  return best;
}

void number_rules(RuleList &rules, uint16_t gap, uint16_t first_id) {
  if (gap == 0 || (rules.size() + 1) * size_t(gap) > 0xFFFF)
    throw std::invalid_argument("rule priorities do not fit 16 bits with this gap");
  for (size_t i = 0; i < rules.size(); ++i) {
    rules[i].priority = uint16_t((i + 1) * gap);
    rules[i].rule_id = uint16_t(first_id + i);
  }
}

bool ranges_full(const Rule &rule) { return !rule.has_port_range(); }

std::string rule_text(const Rule &rule) {
  char buffer[256];
  const unsigned versions = rule.versions & 3;
  const char *versions_text = versions == 3 ? "any" : versions == kVersionIpv4 ? "v4" : versions ? "v6" : "none";
  std::snprintf(buffer, sizeof buffer,
                "id %u prio %u %s %s/%u > %s/%u proto %s%u sport %u-%u dport %u-%u ports %x l4 %x action %u",
                rule.rule_id, rule.priority, versions_text, Address(rule.source).text().c_str(), rule.source_length,
                Address(rule.destination).text().c_str(), rule.destination_length, rule.any_protocol ? "any/" : "",
                rule.protocol, rule.source_port_low, rule.source_port_high, rule.destination_port_low,
                rule.destination_port_high, rule.port_mask, rule.l4_states, rule.action);
  return buffer;
}

// VERDICT
std::string Verdict::text() const {
  static const char *outcomes[] = {"hit", "miss", "non_ip", "unparsed"};
  char buffer[200];
  std::snprintf(buffer, sizeof buffer, "%s action %u rule %u gen %u l4 %u v%c port %u%s%s", outcomes[unsigned(outcome) & 3],
                action, rule_id, generation, unsigned(l4), ipv6 ? '6' : '4', port, unprogrammed ? " unprogrammed" : "",
                node_error ? " error" : "");
  return buffer;
}

uint64_t Verdict::pack() const {
  uint64_t word = rule_id;
  word |= uint64_t(action) << 16;
  word |= uint64_t(generation) << 24;
  word |= uint64_t(outcome == Outcome::hit) << 32;
  word |= uint64_t(outcome == Outcome::non_ip) << 33;
  word |= uint64_t(outcome == Outcome::unparsed) << 34;
  word |= uint64_t(unprogrammed) << 35;
  word |= uint64_t(node_error) << 36;
  word |= uint64_t(unsigned(l4) & 3) << 37;
  word |= uint64_t(ipv6) << 39;
  word |= uint64_t(port & 3) << 40;
  return word;
}

// A word with more than one outcome bit, or reserved bits set, does not
// unpack to itself, so a comparison of packed words catches it
Verdict Verdict::unpack(uint64_t word) {
  Verdict verdict;
  verdict.rule_id = uint16_t(word);
  verdict.action = uint8_t(word >> 16);
  verdict.generation = uint8_t(word >> 24);
  verdict.outcome = (word >> 32 & 1) ? Outcome::hit
                    : (word >> 33 & 1) ? Outcome::non_ip
                    : (word >> 34 & 1) ? Outcome::unparsed
                                       : Outcome::miss;
  verdict.unprogrammed = word >> 35 & 1;
  verdict.node_error = word >> 36 & 1;
  verdict.l4 = L4State(word >> 37 & 3);
  verdict.ipv6 = word >> 39 & 1;
  verdict.port = uint8_t(word >> 40 & 3);
  return verdict;
}

namespace {

Verdict key_fields(const Key &key) {
  Verdict verdict;
  verdict.port = key.port;
  if (key.kind == FrameKind::ip) {
    verdict.l4 = key.l4;
    verdict.ipv6 = key.ipv6;
  }
  return verdict;
}

}  // namespace

Verdict lookup(const Program &program, const Key &key) {
  Verdict verdict = key_fields(key);
  switch (key.kind) {
    case FrameKind::non_ip:
      verdict.outcome = Outcome::non_ip;
      verdict.action = program.defaults.non_ip;
      return verdict;
    case FrameKind::unparsed:
      verdict.outcome = Outcome::unparsed;
      verdict.action = program.defaults.unparsed;
      return verdict;
    case FrameKind::ip:
      break;
  }
  const int index = first_match(program.rules, key);
  if (index < 0) {
    verdict.outcome = Outcome::miss;
    verdict.action = program.defaults.miss;
    return verdict;
  }
  const Rule &rule = program.rules[size_t(index)];
  verdict.outcome = Outcome::hit;
  verdict.action = rule.action;
  verdict.rule_id = rule.rule_id;
  return verdict;
}

// GENERATIONS
void Generations::reset(const Defaults &reset_defaults) {
  history_.clear();
  current_ = 0;
  programmed_ = false;
  commits_ = 0;
  Entry entry;
  entry.program.defaults = reset_defaults;
  history_.push_back(entry);
}

uint8_t Generations::commit(const Program &program, const std::optional<Image> &image) {
  ++commits_;
  current_ = uint8_t(current_ + 1);
  programmed_ = true;
  history_.push_back({commits_, current_, true, program, image});
  if (history_.size() > kHistory) history_.pop_front();
  return current_;
}

std::optional<Verdict> Generations::expect(const Key &key, uint8_t generation, uint64_t earliest,
                                           uint64_t *serial) const {
  for (const Entry &entry : history_) {
    if (entry.serial < earliest || entry.generation != generation) continue;
    Verdict verdict;
    if (entry.image) {
      const std::optional<Verdict> walked = walk_lookup(*entry.image, key);
      if (!walked) return std::nullopt;
      verdict = *walked;
    } else {
      verdict = lookup(entry.program, key);
    }
    verdict.generation = entry.generation;
    verdict.unprogrammed = !entry.programmed;
    if (serial) *serial = entry.serial;
    return verdict;
  }
  return std::nullopt;
}

const Program &Generations::program(uint64_t serial) const {
  for (const Entry &entry : history_)
    if (entry.serial == serial) return entry.program;
  throw std::out_of_range("program no longer kept");
}

bool Generations::walks(uint64_t serial) const {
  for (const Entry &entry : history_)
    if (entry.serial == serial) return entry.image.has_value();
  return false;
}

}  // namespace ka
