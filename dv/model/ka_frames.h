#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "ka_model.h"

// Frames and keys aimed at the ACL's rules and at the parser's limits
namespace ka::frames {

// One IPv6 extension header: hop-by-hop 0, routing 43, fragment 44 or
// destination options 60 (any other type is written the same way)
struct Extension {
  uint8_t type = 60;
  unsigned length = 8;           // bytes, a multiple of 8; a fragment header is 8
  uint16_t fragment_offset = 0;  // in 8-byte units, fragment header only
};

struct Spec {
  std::vector<uint16_t> vlans;  // TPIDs, outer first
  uint16_t ethertype = 0;       // 0 for the one of the IP version
  bool ipv6 = false;
  uint8_t version = 0;  // 0 for the right one
  unsigned ihl = 5;
  uint8_t proto = 6;  // IPv4 protocol, or the next header after the extensions
  Address saddr;
  Address daddr;
  uint16_t sport = 0;
  uint16_t dport = 0;
  uint16_t fragment_offset = 0;  // IPv4, in 8-byte units
  bool more_fragments = false;
  std::vector<Extension> extensions;
  unsigned tcp_options = 0;  // bytes of NOP options, a multiple of 4 up to 40
  unsigned payload = 16;     // bytes after the L4 header
  size_t cut = 0;         // frame cut to this many bytes when not 0
  uint8_t port = 0;       // TUSER
  std::string label;
};

// Ethernet frame of a spec, padded to 60 bytes unless cut
std::vector<uint8_t> build(const Spec &spec);

// Offset of the L4 header in a built frame
size_t l4_offset(const Spec &spec);

// A spec whose key, under 4x25G port numbering, is `key` (an IP key). Draws
// VLAN tags and, for IPv6, a chain of extension headers that the walk takes.
Spec spec_for_key(const Key &key, std::mt19937_64 &rng);

// Keys around every prefix edge and range end of the rules: the first and
// last address of each prefix and one outside either end, lo - 1, lo, hi and
// hi + 1 of each range, and each L4 state, with the other fields inside the
// rule. IPv4 keys whose address leaves the 32-bit space become IPv6 keys.
std::vector<Key> edge_keys(const RuleList &rules, std::mt19937_64 &rng, size_t limit);

// A key inside a rule, or a random one when the rule admits no packet
Key key_inside(const Rule &rule, std::mt19937_64 &rng);

// Frames for the parser's cases: VLAN tags from 0 to 3, non-IP, unparsed
// headers, IPv6 extension chains at and past the limit, fragments of both
// versions, no L4, and frames cut at every header boundary
std::vector<Spec> parser_cases(std::mt19937_64 &rng);

}  // namespace ka::frames
