#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace kp {

// Flow of synthetic test traffic
struct FlowId {
  uint32_t source = 0x0A000001;
  uint32_t destination = 0x0A000002;
  uint16_t sport = 1024;
  uint16_t dport = 80;
  uint8_t protocol = 17;  // 6 or 17 get an L4 header
};

// Ethernet, IPv4 and UDP or TCP headers, padded with a byte pattern to `length`
std::vector<uint8_t> ipv4_frame(const FlowId &flow, unsigned length);
// Same flow carried over IPv6, which the engine keys only with KEY_V6
std::vector<uint8_t> ipv6_frame(const FlowId &flow, unsigned length);
// Ethertype 0x88B5, never keyed
std::vector<uint8_t> non_ip_frame(unsigned length, uint8_t fill = 0);

// Engine candidate sets (sub-tables 0 and 1) and tag of an IPv4 flow under CTRL 0
std::array<uint16_t, 2> flow_sets(const FlowId &flow);
uint32_t flow_tag(const FlowId &flow);

// `count` IPv4 flows whose candidate set in `sub_table` is `set`, the other
// set left to the hash, with distinct tags. Found by varying the source port
// from `first_port`.
std::vector<FlowId> flows_in_set(unsigned sub_table, uint16_t set, unsigned count, uint16_t first_port = 1);

// `count` IPv4 flows whose candidate sets are exactly set0 and set1, with
// distinct tags. The key is affine in the flow's fields, so they are solved
// for, not searched. The addresses, the destination port and the low 12 bits
// of the source port of `base` change; the top 4 bits of the source port
// (the class under the harness's port tree) stay.
std::vector<FlowId> flows_in_sets(uint16_t set0, uint16_t set1, unsigned count, const FlowId &base = FlowId{});

}  // namespace kp
