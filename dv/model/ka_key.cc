#include <algorithm>
#include <cstdio>

#include "ka_model.h"

namespace ka {

namespace {

constexpr size_t kBeatBytes = 32;
constexpr unsigned kVlanLimit = 2;

bool is_extension(uint8_t next_header) {
  return next_header == 0 || next_header == 43 || next_header == 44 || next_header == 60;
}

bool is_l4(uint8_t proto) { return proto == 6 || proto == 17; }

uint16_t be16(const std::vector<uint8_t> &frame, size_t offset) {
  return uint16_t(frame[offset] << 8 | frame[offset + 1]);
}

uint32_t be32(const std::vector<uint8_t> &frame, size_t offset) {
  return uint32_t(be16(frame, offset)) << 16 | be16(frame, offset + 2);
}

Key unparsed(uint8_t port) {
  Key key;
  key.kind = FrameKind::unparsed;
  key.port = port;
  return key;
}

// Ports after a final next header of TCP or UDP at `offset`
void key_ports(Key &key, const std::vector<uint8_t> &frame, size_t received, size_t offset) {
  if (!is_l4(key.proto)) {
    key.l4 = L4State::absent;
  } else if (offset + 4 <= received) {
    key.l4 = L4State::present;
    key.sport = be16(frame, offset);
    key.dport = be16(frame, offset + 2);
  } else {
    key.l4 = L4State::unknown;
  }
}

}  // namespace

// ADDRESS
Address Address::from_bytes(const uint8_t *bytes) {
  Address address;
  for (unsigned i = 0; i < 8; ++i) address.high = address.high << 8 | bytes[i];
  for (unsigned i = 8; i < 16; ++i) address.low = address.low << 8 | bytes[i];
  return address;
}

Address Address::plus(uint64_t value) const {
  Address sum = *this;
  sum.low += value;
  if (sum.low < low) ++sum.high;
  return sum;
}

Address Address::minus(uint64_t value) const {
  Address difference = *this;
  difference.low -= value;
  if (difference.low > low) --difference.high;
  return difference;
}

uint16_t Address::chunk(unsigned index) const {
  const uint64_t word = index < 4 ? high : low;
  return uint16_t(word >> (16 * (3 - index % 4)));
}

std::string Address::text() const {
  char buffer[48];
  if (high == 0 && (low >> 32) == 0) {
    std::snprintf(buffer, sizeof buffer, "%u.%u.%u.%u", unsigned(low >> 24 & 255), unsigned(low >> 16 & 255),
                  unsigned(low >> 8 & 255), unsigned(low & 255));
  } else {
    std::snprintf(buffer, sizeof buffer, "%x:%x:%x:%x:%x:%x:%x:%x", chunk(0), chunk(1), chunk(2), chunk(3), chunk(4),
                  chunk(5), chunk(6), chunk(7));
  }
  return buffer;
}

Address prefix_mask(unsigned length) {
  Address mask;
  if (length >= 128) return {~0ull, ~0ull};
  if (length >= 64) {
    mask.high = ~0ull;
    mask.low = length == 64 ? 0 : ~0ull << (128 - length);
  } else {
    mask.high = length == 0 ? 0 : ~0ull << (64 - length);
  }
  return mask;
}

Address operator&(const Address &a, const Address &b) { return {a.high & b.high, a.low & b.low}; }
Address operator|(const Address &a, const Address &b) { return {a.high | b.high, a.low | b.low}; }
Address operator~(const Address &a) { return {~a.high, ~a.low}; }

// KEY
std::array<uint16_t, kChunks> Key::chunks() const {
  std::array<uint16_t, kChunks> chunk{};
  chunk[0] = uint16_t(unsigned(l4) << 11 | unsigned(ipv6) << 10 | unsigned(port & 3) << 8 | proto);
  chunk[1] = sport;
  chunk[2] = dport;
  for (unsigned i = 0; i < 8; ++i) {
    chunk[3 + i] = saddr.chunk(i);
    chunk[11 + i] = daddr.chunk(i);
  }
  return chunk;
}

std::string Key::text() const {
  static const char *kinds[] = {"ip", "non_ip", "unparsed"};
  static const char *states[] = {"present", "absent", "unknown", "?"};
  char buffer[256];
  std::snprintf(buffer, sizeof buffer, "%s port %u v%c %s proto %u %s:%u > %s:%u", kinds[unsigned(kind) % 3],
                port, ipv6 ? '6' : '4', states[std::min(3u, unsigned(l4))], proto, saddr.text().c_str(), sport,
                daddr.text().c_str(), dport);
  return buffer;
}

namespace {

size_t last_beat_of(const std::vector<uint8_t> &frame) {
  return frame.empty() ? 0 : (frame.size() - 1) / kBeatBytes;
}

// Key of a whole frame, and the beat that closes it. A frame that is not IP
// by its first beat closes there, and an IP frame at the beat of the last byte
// its key reads (never before beat 1) or at its last beat.
Key whole_frame_key(const std::vector<uint8_t> &frame, uint8_t port, size_t last_beat, size_t &close) {
  close = 0;

  // ETHERNET AND VLAN
  size_t offset = 12;
  if (frame.size() < offset + 2) return unparsed(port);
  uint16_t type = be16(frame, offset);
  unsigned tags = 0;
  while (type == 0x8100 || type == 0x88A8) {
    if (++tags > kVlanLimit) return unparsed(port);
    offset += 4;
    if (frame.size() < offset + 2) return unparsed(port);
    type = be16(frame, offset);
  }
  const size_t ip = offset + 2;
  if (type != 0x0800 && type != 0x86DD) {
    Key key;
    key.kind = FrameKind::non_ip;
    key.port = port;
    return key;
  }

  // The version and IHL byte is in the first beat
  const unsigned version = frame.size() > ip ? frame[ip] >> 4 : 0;
  const unsigned ihl = frame.size() > ip ? frame[ip] & 0xF : 0;
  if (frame.size() > ip && (type == 0x0800 ? (version != 4 || ihl < 5) : version != 6)) return unparsed(port);

  size_t last_read = ip + (type == 0x0800 ? 20 : 40) - 1;
  const auto close_at = [&](size_t byte) {
    last_read = std::max(last_read, byte);
    close = std::min(last_beat, std::max<size_t>(1, last_read / kBeatBytes));
  };
  close_at(last_read);

  Key key;
  key.kind = FrameKind::ip;
  key.port = port;

  // IPV4
  if (type == 0x0800) {
    if (frame.size() < ip + 20) return unparsed(port);
    key.proto = frame[ip + 9];
    key.saddr = Address::ipv4(be32(frame, ip + 12));
    key.daddr = Address::ipv4(be32(frame, ip + 16));
    if ((be16(frame, ip + 6) & 0x1FFF) != 0) {
      key.l4 = L4State::absent;
      return key;
    }
    if (is_l4(key.proto)) close_at(ip + 4 * ihl + 3);
    key_ports(key, frame, frame.size(), ip + 4 * ihl);
    return key;
  }

  // IPV6 AND ITS EXTENSION HEADERS
  if (frame.size() < ip + 40) return unparsed(port);
  key.ipv6 = true;
  key.saddr = Address::from_bytes(&frame[ip + 8]);
  key.daddr = Address::from_bytes(&frame[ip + 24]);
  uint8_t next = frame[ip + 6];
  size_t walked = 0;
  for (;;) {
    key.proto = next;
    const size_t header = ip + 40 + walked;
    if (!is_extension(next)) {
      if (is_l4(next)) close_at(header + 3);
      key_ports(key, frame, frame.size(), header);
      return key;
    }

    // A header is read with the bytes the walk needs from it, its Next Header
    // and Hdr Ext Len, or for a fragment header also the offset in bytes 2
    // and 3. One that starts at byte 56, or is cut before those bytes, is not.
    const bool fragment = next == 44;
    const size_t needed = fragment ? 4 : 2;
    if (walked >= kExtLimit) {
      key.l4 = L4State::unknown;
      return key;
    }
    close_at(header + needed - 1);
    if (frame.size() < header + needed) {
      key.l4 = L4State::unknown;
      return key;
    }

    // Its Next Header field is the last one read from here on, even if the
    // header then runs past byte 56 or past the frame's end
    key.proto = frame[header];
    const size_t length = fragment ? 8 : (size_t(frame[header + 1]) + 1) * 8;
    if (walked + length > kExtLimit) {
      key.l4 = L4State::unknown;
      return key;
    }
    if (fragment && (be16(frame, header + 2) >> 3) != 0) {
      key.l4 = L4State::absent;
      return key;
    }
    next = frame[header];
    walked += length;
  }
}

}  // namespace

size_t close_beat(const std::vector<uint8_t> &frame) {
  size_t close = 0;
  whole_frame_key(frame, 0, last_beat_of(frame), close);
  return close;
}

// A keep fault up to the close beat makes the frame UNPARSED, and a later one
// changes nothing. A faulty last beat may add no byte to the frame, and is
// still its last beat.
Key frame_key(const std::vector<uint8_t> &frame, int keep_fault_beat, uint8_t tuser, bool port_mode) {
  const uint8_t port = port_mode ? uint8_t(tuser & 3) : 0;
  const size_t last_beat = std::max(last_beat_of(frame), size_t(std::max(keep_fault_beat, 0)));
  size_t close = 0;
  const Key key = whole_frame_key(frame, port, last_beat, close);
  if (keep_fault_beat >= 0 && size_t(keep_fault_beat) <= close) return unparsed(port);
  return key;
}

}  // namespace ka
