#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "ka_model.h"

// Generated rule sets for the ACL, each an ordered list with distinct
// priorities rising along it. The same seed gives the same list.
namespace ka::gen {

enum class Kind {
  acl_like,           // prefixes of both addresses, protocol, port ranges
  firewall_like,      // few fields per rule, many wildcards
  firewall_hosts,     // blocked source hosts ahead of permitted services
  ipv6_heavy,         // mostly IPv6 prefixes of every length
  nested_prefixes,    // chains of prefixes inside each other, in both orders
  overlapping_ranges, // port ranges that overlap and touch
  random_fields,      // every field drawn at random, adversarial
};

// Every kind, in the order above
const std::vector<Kind> &kinds();
// The kinds that a compiled program must fit (all but random_fields, whose
// lists are for correctness and may not fit any tree)
const std::vector<Kind> &fit_kinds();
const char *kind_name(Kind kind);
// Returns false on an unknown name
bool kind_from_name(const std::string &name, Kind &kind);

// A list of `count` rules of one kind. firewall_hosts splits count evenly
// between blocked hosts and permitted services.
RuleList generate(Kind kind, unsigned count, uint64_t seed);

// The firewall case of the design review: `hosts` rules denying source hosts
// B_i/32, then `services` rules permitting destination S_j, TCP, port P_j
RuleList firewall_hosts_services(unsigned hosts, unsigned services, uint64_t seed);

// Actions of the generated sets
constexpr uint8_t kDeny = 0x00;
constexpr uint8_t kPermit = 0x01;

}  // namespace ka::gen
