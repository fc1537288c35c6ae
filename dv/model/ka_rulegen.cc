#include "ka_rulegen.h"

#include <algorithm>
#include <stdexcept>

namespace ka::gen {

namespace {

using Rng = std::mt19937_64;

constexpr unsigned kIpv4Offset = 96;  // IPv4 /L is length 96 + L
constexpr uint16_t kWidestGap = 64;

const struct {
  Kind kind;
  const char *name;
} kNames[] = {
    {Kind::acl_like, "acl_like"},
    {Kind::firewall_like, "firewall_like"},
    {Kind::firewall_hosts, "firewall_hosts"},
    {Kind::ipv6_heavy, "ipv6_heavy"},
    {Kind::nested_prefixes, "nested_prefixes"},
    {Kind::overlapping_ranges, "overlapping_ranges"},
    {Kind::random_fields, "random_fields"},
};

unsigned draw(Rng &rng, unsigned low, unsigned high) {
  return std::uniform_int_distribution<unsigned>(low, high)(rng);
}

bool chance(Rng &rng, double probability) { return std::uniform_real_distribution<double>(0, 1)(rng) < probability; }

template <class T>
const T &pick(Rng &rng, const std::vector<T> &items) {
  return items[draw(rng, 0, unsigned(items.size() - 1))];
}

uint8_t action(Rng &rng) { return chance(rng, 0.5) ? kPermit : kDeny; }

// Prefix value with the bits below the length cleared
Address trimmed(const Address &value, unsigned length) { return value & prefix_mask(length); }

void set_src4(Rule &rule, uint32_t address, unsigned length) {
  rule.source = trimmed(Address::ipv4(address), kIpv4Offset + length);
  rule.source_length = uint8_t(kIpv4Offset + length);
}

void set_dst4(Rule &rule, uint32_t address, unsigned length) {
  rule.destination = trimmed(Address::ipv4(address), kIpv4Offset + length);
  rule.destination_length = uint8_t(kIpv4Offset + length);
}

Address random_ipv6(Rng &rng) {
  // Global unicast under 2000::/3, so an IPv4 address never falls inside
  Address address{rng(), rng()};
  address.high = (address.high & ~(7ull << 61)) | (1ull << 61);
  return address;
}

// Sites that the address generators draw around, so that rules overlap
struct Sites {
  std::vector<uint32_t> networks4;
  std::vector<Address> networks6;

  explicit Sites(Rng &rng, unsigned count = 24) {
    for (unsigned i = 0; i < count; ++i) {
      networks4.push_back(uint32_t(rng()));
      networks6.push_back(random_ipv6(rng));
    }
  }
  uint32_t near4(Rng &rng) const { return pick(rng, networks4) ^ uint32_t(rng() >> draw(rng, 8, 63)); }
  Address near6(Rng &rng) const {
    Address address = pick(rng, networks6);
    const unsigned shift = draw(rng, 0, 120);
    address.low ^= shift < 64 ? rng() >> shift : 0;
    address.high ^= shift >= 64 ? 0 : (rng() >> 60);
    return address;
  }
};

void set_range(Rng &rng, uint16_t &low, uint16_t &high) {
  static const std::vector<std::pair<uint16_t, uint16_t>> common = {
      {80, 80}, {443, 443}, {22, 22}, {53, 53}, {0, 1023}, {1024, 65535}, {6000, 6063}, {8000, 8999}, {0, 0},
      {65535, 65535}};
  if (chance(rng, 0.6)) {
    const auto &range = pick(rng, common);
    low = range.first;
    high = range.second;
  } else {
    const unsigned a = draw(rng, 0, 0xFFFF);
    const unsigned b = std::min(0xFFFFu, a + draw(rng, 0, 4096));
    low = uint16_t(a);
    high = uint16_t(b);
  }
}

void finish(RuleList &rules) {
  const uint16_t gap = uint16_t(std::max<size_t>(1, std::min<size_t>(kWidestGap, 0xFFFF / (rules.size() + 2))));
  number_rules(rules, gap);
}

// KINDS
RuleList acl_like(unsigned count, Rng &rng) {
  const Sites sites(rng);
  RuleList rules;
  for (unsigned i = 0; i < count; ++i) {
    Rule rule;
    rule.versions = kVersionIpv4;
    set_src4(rule, sites.near4(rng), chance(rng, 0.3) ? 0 : draw(rng, 8, 32));
    set_dst4(rule, sites.near4(rng), draw(rng, 8, 32));
    if (chance(rng, 0.8)) {
      rule.any_protocol = false;
      rule.protocol = chance(rng, 0.6) ? 6 : chance(rng, 0.8) ? 17 : 1;
    }
    if (!rule.any_protocol && (rule.protocol == 6 || rule.protocol == 17)) {
      if (chance(rng, 0.2)) set_range(rng, rule.source_port_low, rule.source_port_high);
      if (chance(rng, 0.8)) set_range(rng, rule.destination_port_low, rule.destination_port_high);
    }
    rule.action = action(rng);
    rules.push_back(rule);
  }
  finish(rules);
  return rules;
}

RuleList firewall_like(unsigned count, Rng &rng) {
  const Sites sites(rng);
  RuleList rules;
  for (unsigned i = 0; i < count; ++i) {
    Rule rule;
    switch (draw(rng, 0, 4)) {
      case 0:  // blocked source host
        rule.versions = kVersionIpv4;
        set_src4(rule, sites.near4(rng), 32);
        rule.action = kDeny;
        break;
      case 1:  // service on a server
        rule.versions = kVersionIpv4;
        set_dst4(rule, sites.near4(rng), 32);
        rule.any_protocol = false;
        rule.protocol = chance(rng, 0.7) ? 6 : 17;
        set_range(rng, rule.destination_port_low, rule.destination_port_high);
        rule.action = kPermit;
        break;
      case 2:  // source network
        rule.versions = kVersionIpv4;
        set_src4(rule, sites.near4(rng), draw(rng, 8, 24));
        rule.action = action(rng);
        break;
      case 3:  // port anywhere
        rule.any_protocol = false;
        rule.protocol = chance(rng, 0.5) ? 6 : 17;
        set_range(rng, rule.destination_port_low, rule.destination_port_high);
        rule.action = action(rng);
        break;
      default:  // ingress port or L4 state alone
        rule.port_mask = uint8_t(draw(rng, 1, 14));
        rule.l4_states = uint8_t(draw(rng, 1, 6));
        rule.action = action(rng);
        break;
    }
    rules.push_back(rule);
  }
  finish(rules);
  return rules;
}

RuleList ipv6_heavy(unsigned count, Rng &rng) {
  const Sites sites(rng);
  RuleList rules;
  for (unsigned i = 0; i < count; ++i) {
    Rule rule;
    if (chance(rng, 0.85)) {
      rule.versions = kVersionIpv6;
      const unsigned source_length = chance(rng, 0.2) ? 0 : draw(rng, 16, 128);
      const unsigned destination_length = draw(rng, 16, 128);
      rule.source = trimmed(sites.near6(rng), source_length);
      rule.source_length = uint8_t(source_length);
      rule.destination = trimmed(sites.near6(rng), destination_length);
      rule.destination_length = uint8_t(destination_length);
    } else {
      rule.versions = kVersionIpv4;
      set_src4(rule, sites.near4(rng), draw(rng, 0, 32));
      set_dst4(rule, sites.near4(rng), draw(rng, 0, 32));
    }
    if (chance(rng, 0.7)) {
      rule.any_protocol = false;
      rule.protocol = chance(rng, 0.5) ? 6 : chance(rng, 0.7) ? 17 : 58;
      if (rule.protocol != 58 && chance(rng, 0.6)) set_range(rng, rule.destination_port_low, rule.destination_port_high);
    }
    if (chance(rng, 0.15)) rule.l4_states = uint8_t(draw(rng, 1, 7));
    rule.action = action(rng);
    rules.push_back(rule);
  }
  finish(rules);
  return rules;
}

RuleList nested_prefixes(unsigned count, Rng &rng) {
  RuleList rules;
  while (rules.size() < count) {
    // One chain, /8 to /32 around one host, listed specific-first or general-first
    const uint32_t host = uint32_t(rng());
    const bool on_source = chance(rng, 0.5);
    const bool specific_first = chance(rng, 0.5);
    std::vector<unsigned> lengths;
    for (unsigned length = draw(rng, 0, 8); length <= 32; length += draw(rng, 1, 8)) lengths.push_back(length);
    if (lengths.back() != 32 && chance(rng, 0.7)) lengths.push_back(32);
    if (specific_first) std::reverse(lengths.begin(), lengths.end());
    for (unsigned length : lengths) {
      if (rules.size() == count) break;
      Rule rule;
      rule.versions = kVersionIpv4;
      if (on_source)
        set_src4(rule, host, length);
      else
        set_dst4(rule, host, length);
      rule.action = action(rng);
      rules.push_back(rule);
    }
    // And the same around an IPv6 host now and then
    if (chance(rng, 0.3)) {
      const Address host6 = random_ipv6(rng);
      for (unsigned length = draw(rng, 0, 16); length <= 128 && rules.size() < count; length += draw(rng, 1, 24)) {
        Rule rule;
        rule.versions = kVersionIpv6;
        rule.source = trimmed(host6, length);
        rule.source_length = uint8_t(length);
        rule.action = action(rng);
        rules.push_back(rule);
      }
    }
  }
  finish(rules);
  return rules;
}

RuleList overlapping_ranges(unsigned count, Rng &rng) {
  // Edges shared between ranges, so that ranges touch, nest and cross
  std::vector<unsigned> edges = {0, 1, 1023, 1024, 65534, 65535};
  for (unsigned i = 0; i < 24; ++i) edges.push_back(draw(rng, 0, 0xFFFF));
  RuleList rules;
  for (unsigned i = 0; i < count; ++i) {
    Rule rule;
    rule.any_protocol = chance(rng, 0.3);
    rule.protocol = chance(rng, 0.5) ? 6 : 17;
    auto range = [&](uint16_t &low, uint16_t &high) {
      unsigned a = pick(rng, edges);
      unsigned b = chance(rng, 0.3) ? a : pick(rng, edges);
      if (a > b) std::swap(a, b);
      low = uint16_t(a);
      high = uint16_t(b);
    };
    if (chance(rng, 0.8)) range(rule.destination_port_low, rule.destination_port_high);
    if (chance(rng, 0.5)) range(rule.source_port_low, rule.source_port_high);
    if (chance(rng, 0.3)) {
      rule.versions = kVersionIpv4;
      set_dst4(rule, 0x0A000000u | (uint32_t(rng()) & 0xFFFF), draw(rng, 8, 32));
    }
    rule.action = action(rng);
    rules.push_back(rule);
  }
  finish(rules);
  return rules;
}

RuleList random_fields(unsigned count, Rng &rng) {
  const Sites sites(rng, 6);
  RuleList rules;
  for (unsigned i = 0; i < count; ++i) {
    Rule rule;
    rule.versions = uint8_t(draw(rng, 1, 3));
    const bool v4 = rule.versions == kVersionIpv4;
    const unsigned source_length = v4 ? kIpv4Offset + draw(rng, 0, 32) : draw(rng, 0, 128);
    const unsigned destination_length = v4 ? kIpv4Offset + draw(rng, 0, 32) : draw(rng, 0, 128);
    rule.source = trimmed(v4 ? Address::ipv4(sites.near4(rng)) : sites.near6(rng), source_length);
    rule.source_length = uint8_t(source_length);
    rule.destination = trimmed(v4 ? Address::ipv4(sites.near4(rng)) : sites.near6(rng), destination_length);
    rule.destination_length = uint8_t(destination_length);
    rule.any_protocol = chance(rng, 0.4);
    rule.protocol = uint8_t(chance(rng, 0.6) ? (chance(rng, 0.5) ? 6 : 17) : draw(rng, 0, 255));
    if (chance(rng, 0.5)) set_range(rng, rule.source_port_low, rule.source_port_high);
    if (chance(rng, 0.5)) set_range(rng, rule.destination_port_low, rule.destination_port_high);
    rule.port_mask = uint8_t(chance(rng, 0.7) ? kPortsAny : draw(rng, 0, 15));
    rule.l4_states = uint8_t(chance(rng, 0.7) ? kL4Any : draw(rng, 0, 7));
    rule.action = uint8_t(rng());
    rules.push_back(rule);
  }
  finish(rules);
  return rules;
}

}  // namespace

const std::vector<Kind> &kinds() {
  static const std::vector<Kind> all = {Kind::acl_like,        Kind::firewall_like,      Kind::firewall_hosts,
                                        Kind::ipv6_heavy,      Kind::nested_prefixes,    Kind::overlapping_ranges,
                                        Kind::random_fields};
  return all;
}

const std::vector<Kind> &fit_kinds() {
  static const std::vector<Kind> fit = {Kind::acl_like,   Kind::firewall_like,   Kind::firewall_hosts,
                                        Kind::ipv6_heavy, Kind::nested_prefixes, Kind::overlapping_ranges};
  return fit;
}

const char *kind_name(Kind kind) {
  for (const auto &entry : kNames)
    if (entry.kind == kind) return entry.name;
  return "unknown";
}

bool kind_from_name(const std::string &name, Kind &kind) {
  for (const auto &entry : kNames) {
    if (name == entry.name) {
      kind = entry.kind;
      return true;
    }
  }
  return false;
}

RuleList firewall_hosts_services(unsigned hosts, unsigned services, uint64_t seed) {
  Rng rng(seed);
  RuleList rules;
  std::vector<uint32_t> blocked;
  while (blocked.size() < hosts) {
    const uint32_t host = 0xC6120000u | uint32_t(rng() & 0x1FFFF);  // 198.18.0.0/15
    if (std::find(blocked.begin(), blocked.end(), host) == blocked.end()) blocked.push_back(host);
  }
  for (uint32_t host : blocked) {
    Rule rule;
    rule.versions = kVersionIpv4;
    set_src4(rule, host, 32);
    rule.action = kDeny;
    rules.push_back(rule);
  }
  for (unsigned j = 0; j < services; ++j) {
    Rule rule;
    rule.versions = kVersionIpv4;
    set_dst4(rule, 0x0A140000u + uint32_t(draw(rng, 1, 0xFFFE)), 32);  // 10.20.0.0/16
    rule.any_protocol = false;
    rule.protocol = 6;
    const uint16_t port = uint16_t(draw(rng, 1, 0xFFFF));
    rule.destination_port_low = port;
    rule.destination_port_high = port;
    rule.action = kPermit;
    rules.push_back(rule);
  }
  finish(rules);
  return rules;
}

RuleList generate(Kind kind, unsigned count, uint64_t seed) {
  Rng rng(seed ^ (uint64_t(kind) << 56));
  switch (kind) {
    case Kind::acl_like:
      return acl_like(count, rng);
    case Kind::firewall_like:
      return firewall_like(count, rng);
    case Kind::firewall_hosts:
      return firewall_hosts_services(count / 2, count - count / 2, seed);
    case Kind::ipv6_heavy:
      return ipv6_heavy(count, rng);
    case Kind::nested_prefixes:
      return nested_prefixes(count, rng);
    case Kind::overlapping_ranges:
      return overlapping_ranges(count, rng);
    case Kind::random_fields:
      return random_fields(count, rng);
  }
  throw std::invalid_argument("unknown rule set kind");
}

}  // namespace ka::gen
