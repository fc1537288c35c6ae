#ifndef KT_ACL_RULE_H
#define KT_ACL_RULE_H

#include <cstdint>

// A 128-bit address, bit 127 first on the wire. IPv4 sits in bits 31:0.
struct KtAclAddr {
  uint64_t high = 0;  // bits 127:64
  uint64_t low = 0;   // bits 63:0

  static KtAclAddr ipv4(uint32_t address) { return KtAclAddr{0, address}; }
  bool operator==(const KtAclAddr &other) const { return high == other.high && low == other.low; }
};

// One rule of the ordered list, as the driver compiles it and the linear
// search reads it. Lengths are in the 128-bit space, so an IPv4 /L is 96 + L.
struct KtAclRule {
  uint8_t versions = 3;  // bit 0 IPv4, bit 1 IPv6
  KtAclAddr source;
  uint8_t source_length = 0;  // 0 to 128
  KtAclAddr destination;
  uint8_t destination_length = 0;
  bool any_protocol = true;
  uint8_t protocol = 0;
  uint16_t source_port_low = 0;
  uint16_t source_port_high = 0xFFFF;
  uint16_t destination_port_low = 0;
  uint16_t destination_port_high = 0xFFFF;
  uint8_t port_mask = 0xF;  // bit p accepts ingress port p
  uint8_t l4_states = 7;    // bit 0 present, bit 1 absent, bit 2 unknown
  uint16_t priority = 0;    // lowest matching value wins, distinct along the list
  uint16_t rule_id = 0;
  uint8_t action = 0;

  void set_source_ipv4(uint32_t address, unsigned length)
  {
    source = KtAclAddr::ipv4(address);
    source_length = static_cast<uint8_t>(96 + length);
  }

  void set_destination_ipv4(uint32_t address, unsigned length)
  {
    destination = KtAclAddr::ipv4(address);
    destination_length = static_cast<uint8_t>(96 + length);
  }

  // A rule that names a port range matches only packets whose L4 state is present
  bool has_port_range() const
  {
    return source_port_low != 0 || source_port_high != 0xFFFF || destination_port_low != 0
           || destination_port_high != 0xFFFF;
  }
};

#endif
