#include "ka_frames.h"

#include <algorithm>

namespace ka::frames {

namespace {

using Rng = std::mt19937_64;

constexpr size_t kMinFrame = 60;
constexpr unsigned kIpv4Offset = 96;

unsigned draw(Rng &rng, unsigned low, unsigned high) {
  return std::uniform_int_distribution<unsigned>(low, high)(rng);
}

bool chance(Rng &rng, double probability) { return std::uniform_real_distribution<double>(0, 1)(rng) < probability; }

void put16(std::vector<uint8_t> &bytes, uint16_t value) {
  bytes.push_back(uint8_t(value >> 8));
  bytes.push_back(uint8_t(value));
}

void put_address(std::vector<uint8_t> &bytes, const Address &address, bool ipv6) {
  if (ipv6) {
    for (int shift = 56; shift >= 0; shift -= 8) bytes.push_back(uint8_t(address.high >> shift));
    for (int shift = 56; shift >= 0; shift -= 8) bytes.push_back(uint8_t(address.low >> shift));
  } else {
    for (int shift = 24; shift >= 0; shift -= 8) bytes.push_back(uint8_t(address.low >> shift));
  }
}

uint16_t checksum(const std::vector<uint8_t> &bytes, size_t offset, size_t length) {
  uint32_t sum = 0;
  for (size_t i = 0; i + 1 < length; i += 2) sum += uint32_t(bytes[offset + i] << 8 | bytes[offset + i + 1]);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return uint16_t(~sum);
}

bool fits_ipv4(const Address &address) { return address.high == 0 && (address.low >> 32) == 0; }

// Highest address of a prefix
Address prefix_last(const Address &value, unsigned length) { return value | ~prefix_mask(length); }

Address random_inside(const Address &value, unsigned length, Rng &rng) {
  const Address random{rng(), rng()};
  return (value & prefix_mask(length)) | (random & ~prefix_mask(length));
}

uint16_t random_in(uint16_t low, uint16_t high, Rng &rng) { return uint16_t(draw(rng, low, high)); }

}  // namespace

// BUILD
size_t l4_offset(const Spec &spec) {
  size_t offset = 14 + 4 * spec.vlans.size();
  if (spec.ipv6) {
    offset += 40;
    for (const Extension &extension : spec.extensions) offset += extension.type == 44 ? 8 : extension.length;
  } else {
    offset += 4 * spec.ihl;
  }
  return offset;
}

std::vector<uint8_t> build(const Spec &spec) {
  std::vector<uint8_t> bytes = {0x02, 0x00, 0x00, 0x00, 0x00, 0x01, 0x02, 0x00, 0x00, 0x00, 0x00, 0x02};
  uint16_t vlan_id = 100;
  for (uint16_t tpid : spec.vlans) {
    put16(bytes, tpid);
    put16(bytes, vlan_id++);
  }
  put16(bytes, spec.ethertype ? spec.ethertype : spec.ipv6 ? 0x86DD : 0x0800);

  // L4 header and payload first, so that the IP lengths are known
  std::vector<uint8_t> l4;
  if (spec.proto == 6 || spec.proto == 17) {
    put16(l4, spec.sport);
    put16(l4, spec.dport);
    if (spec.proto == 6) {
      const unsigned options = std::min(40u, spec.tcp_options / 4 * 4);
      for (unsigned i = 0; i < 8; ++i) l4.push_back(uint8_t(i));
      l4.push_back(uint8_t((5 + options / 4) << 4));
      l4.push_back(0x18);
      put16(l4, 0x2000);
      put16(l4, 0);
      put16(l4, 0);
      l4.insert(l4.end(), options, 1);
    } else {
      put16(l4, uint16_t(8 + spec.payload));
      put16(l4, 0);
    }
  }
  for (unsigned i = 0; i < spec.payload; ++i) l4.push_back(uint8_t(0xA0 + i));

  const size_t ip = bytes.size();
  if (spec.ipv6) {
    std::vector<uint8_t> chain;
    for (size_t i = 0; i < spec.extensions.size(); ++i) {
      const Extension &extension = spec.extensions[i];
      const uint8_t next = i + 1 < spec.extensions.size() ? spec.extensions[i + 1].type : spec.proto;
      const size_t start = chain.size();
      chain.push_back(next);
      if (extension.type == 44) {
        chain.push_back(0);
        put16(chain, uint16_t(extension.fragment_offset << 3 | 1));
        for (unsigned j = 0; j < 4; ++j) chain.push_back(uint8_t(0x11 * (j + 1)));
      } else {
        const unsigned length = std::max(8u, extension.length);
        chain.push_back(uint8_t(length / 8 - 1));
        // PadN option over the rest of the header
        chain.push_back(1);
        chain.push_back(uint8_t(length - 4));
        while (chain.size() < start + length) chain.push_back(0);
      }
    }
    const uint8_t first = spec.extensions.empty() ? spec.proto : spec.extensions.front().type;
    bytes.push_back(uint8_t((spec.version ? spec.version : 6) << 4));
    bytes.push_back(0);
    put16(bytes, 0x1234);
    put16(bytes, uint16_t(chain.size() + l4.size()));
    bytes.push_back(first);
    bytes.push_back(64);
    put_address(bytes, spec.saddr, true);
    put_address(bytes, spec.daddr, true);
    bytes.insert(bytes.end(), chain.begin(), chain.end());
  } else {
    const unsigned ihl = spec.ihl;
    const unsigned header = std::max(20u, 4 * ihl);
    bytes.push_back(uint8_t((spec.version ? spec.version : 4) << 4 | (ihl & 0xF)));
    bytes.push_back(0);
    put16(bytes, uint16_t(header + l4.size()));
    put16(bytes, 0x4242);
    put16(bytes, uint16_t((spec.more_fragments ? 0x2000 : 0) | (spec.fragment_offset & 0x1FFF)));
    bytes.push_back(64);
    bytes.push_back(spec.proto);
    put16(bytes, 0);
    put_address(bytes, spec.saddr, false);
    put_address(bytes, spec.daddr, false);
    // NOP options
    while (bytes.size() < ip + header) bytes.push_back(1);
    const uint16_t sum = checksum(bytes, ip, 20);
    bytes[ip + 10] = uint8_t(sum >> 8);
    bytes[ip + 11] = uint8_t(sum);
    if (header > 20) {
      bytes[ip + 10] = 0;
      bytes[ip + 11] = 0;
      const uint16_t full = checksum(bytes, ip, header);
      bytes[ip + 10] = uint8_t(full >> 8);
      bytes[ip + 11] = uint8_t(full);
    }
  }
  bytes.insert(bytes.end(), l4.begin(), l4.end());
  if (bytes.size() < kMinFrame) bytes.resize(kMinFrame, 0);
  if (spec.cut && spec.cut < bytes.size()) bytes.resize(spec.cut);
  return bytes;
}

// KEYS TO FRAMES
Spec spec_for_key(const Key &key, Rng &rng) {
  Spec spec;
  spec.port = key.port;
  spec.ipv6 = key.ipv6;
  spec.saddr = key.saddr;
  spec.daddr = key.daddr;
  spec.proto = key.proto;
  spec.payload = draw(rng, 0, 40);
  const unsigned tags = draw(rng, 0, 4) / 2;
  for (unsigned i = 0; i < tags; ++i) spec.vlans.push_back(chance(rng, 0.5) ? 0x8100 : 0x88A8);
  if (!key.ipv6 && chance(rng, 0.2)) spec.ihl = draw(rng, 6, 15);
  if (key.ipv6 && chance(rng, 0.4)) {
    // A chain the walk takes whole: first fragments and options within 56 bytes
    unsigned used = 0;
    while (chance(rng, 0.6)) {
      static const uint8_t types[] = {0, 43, 44, 60};
      Extension extension;
      extension.type = types[draw(rng, 0, 3)];
      extension.length = extension.type == 44 ? 8 : 8 * draw(rng, 1, 3);
      if (used + extension.length > kExtLimit) break;
      used += extension.length;
      spec.extensions.push_back(extension);
    }
  }

  switch (key.l4) {
    case L4State::present:
      spec.sport = key.sport;
      spec.dport = key.dport;
      spec.label = "present";
      break;
    case L4State::absent:
      spec.label = "absent";
      if (key.proto == 6 || key.proto == 17) {
        // Only a non-first fragment leaves TCP or UDP without ports
        if (key.ipv6) {
          Extension fragment;
          fragment.type = 44;
          fragment.fragment_offset = uint16_t(draw(rng, 1, 8191));
          unsigned used = 0;
          for (const Extension &extension : spec.extensions) used += extension.length;
          if (used + 8 > kExtLimit) spec.extensions.clear();
          spec.extensions.push_back(fragment);
        } else {
          spec.fragment_offset = uint16_t(draw(rng, 1, 8191));
          spec.more_fragments = chance(rng, 0.5);
        }
        spec.label = "non_first_fragment";
      }
      break;
    case L4State::unknown:
      spec.label = "unknown";
      if (key.ipv6 && (key.proto == 0 || key.proto == 43 || key.proto == 44 || key.proto == 60)) {
        // Chain still going after 56 bytes, last next header read = proto
        spec.extensions.clear();
        for (unsigned used = 0; used < kExtLimit; used += 8) spec.extensions.push_back({60, 8, 0});
        spec.extensions.push_back({key.proto, 8, 0});
        spec.proto = 6;
        spec.label = "chain_past_limit";
      } else {
        // Cut before the ports complete
        spec.cut = l4_offset(spec) + draw(rng, 0, 3);
        spec.label = "cut_before_ports";
      }
      break;
  }
  return spec;
}

// EDGES
Key key_inside(const Rule &rule, Rng &rng) {
  Key key;
  key.kind = FrameKind::ip;
  key.port = uint8_t(draw(rng, 0, 3));
  for (unsigned tries = 0; tries < 8 && !((rule.port_mask >> key.port) & 1); ++tries) key.port = uint8_t(draw(rng, 0, 3));
  const bool v4_only = rule.versions == kVersionIpv4;
  const bool v6_only = rule.versions == kVersionIpv6;
  key.saddr = random_inside(rule.source, rule.source_length, rng);
  key.daddr = random_inside(rule.destination, rule.destination_length, rng);
  if (!v6_only && rule.source_length >= kIpv4Offset && rule.destination_length >= kIpv4Offset && (v4_only || chance(rng, 0.5))) {
    key.saddr.high = 0;
    key.saddr.low &= 0xFFFFFFFFull;
    key.daddr.high = 0;
    key.daddr.low &= 0xFFFFFFFFull;
    key.saddr = (rule.source & prefix_mask(rule.source_length)) | (key.saddr & ~prefix_mask(rule.source_length));
    key.daddr = (rule.destination & prefix_mask(rule.destination_length)) | (key.daddr & ~prefix_mask(rule.destination_length));
  }
  key.ipv6 = !(fits_ipv4(key.saddr) && fits_ipv4(key.daddr)) || v6_only || (!v4_only && chance(rng, 0.3));
  key.proto = rule.any_protocol ? (chance(rng, 0.5) ? 6 : 17) : rule.protocol;
  // A proto that the walk takes as an extension header cannot be final
  if (key.ipv6 && (key.proto == 0 || key.proto == 43 || key.proto == 44 || key.proto == 60)) key.l4 = L4State::unknown;
  else if (key.proto == 6 || key.proto == 17) key.l4 = L4State::present;
  else key.l4 = L4State::absent;
  if ((rule.l4_states >> unsigned(key.l4) & 1) == 0 && (key.proto == 6 || key.proto == 17)) {
    // A TCP or UDP key can take any state
    for (unsigned state = 0; state < 3; ++state)
      if ((rule.l4_states >> state) & 1) key.l4 = L4State(state);
  }
  if (key.l4 == L4State::present) {
    key.sport = random_in(rule.source_port_low, std::max(rule.source_port_low, rule.source_port_high), rng);
    key.dport = random_in(rule.destination_port_low, std::max(rule.destination_port_low, rule.destination_port_high), rng);
  }
  return key;
}

std::vector<Key> edge_keys(const RuleList &rules, Rng &rng, size_t limit) {
  std::vector<Key> keys;
  auto add = [&](Key key) {
    if (key.l4 != L4State::present) {
      key.sport = 0;
      key.dport = 0;
    }
    if (!key.ipv6 && !(fits_ipv4(key.saddr) && fits_ipv4(key.daddr))) key.ipv6 = true;
    const bool extension = key.proto == 0 || key.proto == 43 || key.proto == 44 || key.proto == 60;
    if (key.ipv6 && extension) key.l4 = L4State::unknown;
    // Only TCP and UDP, or a chain past the limit, can leave the L4 state unknown
    if (key.l4 == L4State::unknown && key.proto != 6 && key.proto != 17 && !(key.ipv6 && extension)) key.proto = 6;
    keys.push_back(key);
  };
  std::vector<size_t> order(rules.size());
  for (size_t i = 0; i < order.size(); ++i) order[i] = i;
  std::shuffle(order.begin(), order.end(), rng);

  for (size_t index : order) {
    if (keys.size() >= limit) break;
    const Rule &rule = rules[index];
    const Key inside = key_inside(rule, rng);
    add(inside);

    // Prefix edges of both addresses
    for (int which = 0; which < 2; ++which) {
      const Address &value = which ? rule.destination : rule.source;
      const unsigned length = which ? rule.destination_length : rule.source_length;
      const Address first = value & prefix_mask(length);
      const Address last = prefix_last(value, length);
      for (const Address &address : {first, first.minus(1), last, last.plus(1)}) {
        Key key = inside;
        (which ? key.daddr : key.saddr) = address;
        add(key);
      }
    }

    // Range ends
    if (!ranges_full(rule)) {
      for (int which = 0; which < 2; ++which) {
        const uint16_t low = which ? rule.destination_port_low : rule.source_port_low;
        const uint16_t high = which ? rule.destination_port_high : rule.source_port_high;
        for (int value : {int(low) - 1, int(low), int(high), int(high) + 1}) {
          if (value < 0 || value > 0xFFFF) continue;
          Key key = inside;
          key.l4 = L4State::present;
          if (key.proto != 6 && key.proto != 17) key.proto = 6;
          (which ? key.dport : key.sport) = uint16_t(value);
          add(key);
        }
      }
    }

    // Each L4 state, version and ingress port
    for (unsigned state = 0; state < 3; ++state) {
      Key key = inside;
      key.l4 = L4State(state);
      if (key.l4 == L4State::present && key.proto != 6 && key.proto != 17) continue;
      if (key.l4 == L4State::absent && key.ipv6 && (key.proto == 0 || key.proto == 43 || key.proto == 44 || key.proto == 60))
        continue;
      add(key);
    }
    Key other = inside;
    other.ipv6 = !other.ipv6;
    add(other);
    Key moved = inside;
    moved.port = uint8_t((moved.port + 1) & 3);
    add(moved);
    if (!rule.any_protocol) {
      Key protocol = inside;
      protocol.proto = uint8_t(rule.protocol ^ 1);
      if (protocol.proto != 6 && protocol.proto != 17) protocol.l4 = L4State::absent;
      add(protocol);
    }
  }
  if (keys.size() > limit) keys.resize(limit);
  return keys;
}

// PARSER CASES
std::vector<Spec> parser_cases(Rng &rng) {
  std::vector<Spec> cases;
  Spec v4;
  v4.saddr = Address::ipv4(0x0A010203);
  v4.daddr = Address::ipv4(0xC0A80001);
  v4.sport = 40000;
  v4.dport = 22;
  Spec v6 = v4;
  v6.ipv6 = true;
  v6.saddr = {0x20010DB800010000ull, 0x10};
  v6.daddr = {0x20010DB800020000ull, 0x20};
  auto add = [&](Spec spec, const std::string &label) {
    spec.label = label;
    spec.port = uint8_t(draw(rng, 0, 3));
    cases.push_back(spec);
  };

  // VLAN tags, 0 to 3, of both TPIDs
  for (unsigned tags = 0; tags <= 3; ++tags) {
    for (unsigned outer = 0; outer < 2; ++outer) {
      Spec spec = v4;
      spec.vlans.assign(tags, outer ? 0x88A8 : 0x8100);
      if (tags) spec.vlans.back() = 0x8100;
      add(spec, "vlan" + std::to_string(tags) + "_v4");
      spec.ipv6 = true;
      spec.saddr = v6.saddr;
      spec.daddr = v6.daddr;
      add(spec, "vlan" + std::to_string(tags) + "_v6");
    }
  }

  // Non-IP, and IP headers that cannot be keyed
  for (uint16_t type : {0x0806, 0x88CC, 0x8847, 0x9100, 0x86DC, 0x0801}) {
    Spec spec = v4;
    spec.ethertype = type;
    add(spec, "non_ip");
  }
  for (uint8_t version : {0, 5, 6, 15}) {
    Spec spec = v4;
    spec.version = version;
    add(spec, "v4_version" + std::to_string(version));
  }
  for (uint8_t version : {0, 4, 7}) {
    Spec spec = v6;
    spec.version = version;
    add(spec, "v6_version" + std::to_string(version));
  }
  for (unsigned ihl : {0u, 1u, 4u}) {
    Spec spec = v4;
    spec.ihl = ihl;
    add(spec, "ihl" + std::to_string(ihl));
  }

  // Cuts at and around every header end
  for (unsigned tags : {0u, 2u}) {
    Spec spec = v4;
    spec.vlans.assign(tags, 0x8100);
    const size_t ip = 14 + 4 * tags;
    for (size_t cut : {ip - 2, ip - 1, ip, ip + 10, ip + 19, ip + 20, ip + 21, ip + 23, ip + 24}) {
      spec.cut = cut;
      add(spec, "v4_cut" + std::to_string(cut));
    }
    spec = v6;
    spec.vlans.assign(tags, 0x88A8);
    for (size_t cut : {ip + 6, ip + 39, ip + 40, ip + 41, ip + 43, ip + 44}) {
      spec.cut = cut;
      add(spec, "v6_cut" + std::to_string(cut));
    }
  }

  // IPv6 extension headers one by one, and each cut short
  for (uint8_t type : {0, 43, 44, 60}) {
    for (unsigned length : {8u, 16u, 56u}) {
      if (type == 44 && length != 8) continue;
      for (uint8_t proto : {6, 17, 58}) {
        Spec spec = v6;
        spec.proto = proto;
        spec.extensions = {{type, length, 0}};
        add(spec, "ext" + std::to_string(type) + "_" + std::to_string(length) + "_p" + std::to_string(proto));
      }
      Spec spec = v6;
      spec.extensions = {{type, length, 0}};
      for (size_t extra : {size_t(0), size_t(1), size_t(2), size_t(3), size_t(length), size_t(length + 3)}) {
        spec.cut = 14 + 40 + extra;
        add(spec, "ext" + std::to_string(type) + "_cut" + std::to_string(extra));
      }
    }
  }

  // Chains at the 56-byte limit and past it
  static const uint8_t types[] = {0, 43, 44, 60};
  for (unsigned round = 0; round < 24; ++round) {
    Spec spec = v6;
    spec.proto = round % 3 == 2 ? 58 : uint8_t(round % 2 ? 17 : 6);
    unsigned used = 0;
    const unsigned target = round < 8 ? kExtLimit : round < 16 ? kExtLimit + 8 : kExtLimit - 8;
    while (used < target) {
      Extension extension;
      extension.type = types[draw(rng, 0, 3)];
      extension.length = extension.type == 44 ? 8 : 8 * draw(rng, 1, std::max(1u, std::min(4u, (target - used) / 8)));
      used += extension.length;
      spec.extensions.push_back(extension);
    }
    add(spec, used == kExtLimit ? "chain_at_limit" : used > kExtLimit ? "chain_past_limit" : "chain_below_limit");
  }
  // One header that runs past byte 56, and a chain of 56 bytes of options
  {
    Spec spec = v6;
    spec.extensions = {{60, 48, 0}, {0, 16, 0}};
    add(spec, "header_across_limit");
    spec.extensions = {{0, 56, 0}};
    add(spec, "one_header_at_limit");
    spec.extensions = {{0, 64, 0}};
    add(spec, "one_header_past_limit");
    spec.extensions = {{43, 8, 0}, {0, 8, 0}, {60, 8, 0}, {44, 8, 0}, {60, 8, 0}, {43, 8, 0}, {0, 8, 0}};
    add(spec, "seven_headers");
  }

  // Fragments: first and non-first, both versions, TCP, UDP and other
  for (uint8_t proto : {6, 17, 1}) {
    for (uint16_t offset : {0, 1, 185, 8191}) {
      Spec spec = v4;
      spec.proto = proto;
      spec.fragment_offset = offset;
      spec.more_fragments = true;
      add(spec, "v4_frag" + std::to_string(offset) + "_p" + std::to_string(proto));
      spec = v6;
      spec.proto = proto == 1 ? 58 : proto;
      spec.extensions = {{44, 8, offset}};
      add(spec, "v6_frag" + std::to_string(offset) + "_p" + std::to_string(spec.proto));
      spec.extensions = {{0, 8, 0}, {44, 8, offset}, {60, 16, 0}};
      add(spec, "v6_frag_in_chain" + std::to_string(offset));
    }
  }
  {
    Spec spec = v4;
    spec.fragment_offset = 0;
    spec.more_fragments = false;
    spec.proto = 6;
    add(spec, "v4_df");
  }

  // No L4 header
  for (uint8_t proto : {1, 2, 47, 50, 132}) {
    Spec spec = v4;
    spec.proto = proto;
    add(spec, "v4_proto" + std::to_string(proto));
  }
  for (uint8_t proto : {58, 59, 50, 132}) {
    Spec spec = v6;
    spec.proto = proto;
    add(spec, "v6_next" + std::to_string(proto));
  }

  // TCP and UDP cut before the ports complete, and IPv4 options cut short
  for (bool ipv6 : {false, true}) {
    for (uint8_t proto : {6, 17}) {
      Spec spec = ipv6 ? v6 : v4;
      spec.proto = proto;
      const size_t l4 = l4_offset(spec);
      for (size_t cut : {l4, l4 + 1, l4 + 3, l4 + 4}) {
        spec.cut = cut;
        add(spec, std::string(ipv6 ? "v6" : "v4") + "_ports_cut" + std::to_string(cut - l4));
      }
    }
  }
  {
    Spec spec = v4;
    spec.ihl = 15;
    spec.cut = 14 + 30;
    add(spec, "v4_options_cut");
    spec.cut = 0;
    add(spec, "v4_ihl15");
  }
  return cases;
}

}  // namespace ka::frames
