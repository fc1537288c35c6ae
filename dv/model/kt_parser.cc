#include <algorithm>

#include "kt_model.h"

namespace kt {

// CRC
namespace {

uint32_t reflected_crc(const uint8_t *data, size_t length, uint32_t polynomial) {
  uint32_t crc = 0xFFFFFFFF;
  for (size_t i = 0; i < length; ++i) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ ((crc & 1) ? polynomial : 0);
  }
  return crc ^ 0xFFFFFFFF;
}

uint16_t be16(const std::vector<uint8_t> &frame, size_t offset) {
  return uint16_t(frame[offset] << 8 | frame[offset + 1]);
}

unsigned beat_of(size_t byte) { return unsigned(byte / kBeatBytes); }

constexpr unsigned kRecordBeatLimit = 5;  // sixth beat

}  // namespace

uint32_t crc32(const uint8_t *data, size_t length) {
  return reflected_crc(data, length, 0xEDB88320);
}

uint32_t crc32c(const uint8_t *data, size_t length) {
  return reflected_crc(data, length, 0x82F63B78);
}

Parsed parse_frame(const std::vector<uint8_t> &frame, int keep_fault_beat, uint8_t tuser,
                   bool port_mode, bool key_v6) {
  Parsed p;
  const size_t size = frame.size();
  const unsigned last_beat = size ? beat_of(size - 1) : 0;
  bool truncated = false;
  bool malformed = false;
  size_t header_end = 0;  // bytes the parser needs
  unsigned ip_header_length = 0;
  uint32_t ip_length = 0;
  size_t l4_offset = 0;

  p.port = port_mode ? (tuser & 3) : 0;

  // ETHERNET AND VLAN
  size_t offset = 12;
  header_end = 14;
  if (size < 14) {
    truncated = true;
  } else {
    uint16_t type = be16(frame, offset);
    while ((type == 0x8100 || type == 0x88A8) && p.vlans < 2) {
      ++p.vlans;
      offset += 4;
      header_end = offset + 2;
      if (size < header_end) {
        truncated = true;
        break;
      }
      type = be16(frame, offset);
    }
    if (!truncated) p.ethertype = type;
    offset += 2;
  }

  const bool ethertype_ip4 = !truncated && p.ethertype == 0x0800;
  const bool ethertype_ip6 = !truncated && p.ethertype == 0x86DD;

  // IPV4
  if (ethertype_ip4) {
    const size_t ip = offset;
    if (size >= ip + 4) {
      p.length = be16(frame, ip + 2);
      ip_length = p.length;
    }
    header_end = ip + 20;
    if (size < ip + 1) {
      truncated = true;
    } else {
      const unsigned version = frame[ip] >> 4;
      const unsigned ihl = frame[ip] & 0xF;
      if (version != 4 || ihl < 5) malformed = true;
      if (ihl >= 5) header_end = ip + 4 * ihl;
      if (size < header_end) truncated = true;
    }
    if (!truncated && !malformed) {
      ip_header_length = 4 * (frame[ip] & 0xF);
      p.ip4 = true;
      p.protocol = frame[ip + 9];
      p.fragment = (be16(frame, ip + 6) & 0x1FFF) != 0;
      std::copy(frame.begin() + ip + 12, frame.begin() + ip + 16, p.source.begin() + 12);
      std::copy(frame.begin() + ip + 16, frame.begin() + ip + 20, p.destination.begin() + 12);
      l4_offset = ip + ip_header_length;
    }
  }

  // IPV6
  if (ethertype_ip6) {
    const size_t ip = offset;
    if (size >= ip + 6) {
      ip_length = uint32_t(be16(frame, ip + 4)) + 40;
      p.length_saturated = ip_length > 0xFFFF;
      p.length = uint16_t(std::min<uint32_t>(ip_length, 0xFFFF));
    }
    header_end = ip + 40;
    if (size >= ip + 1 && (frame[ip] >> 4) != 6) malformed = true;
    if (size < header_end) truncated = true;
    if (!truncated && !malformed) {
      ip_header_length = 40;
      p.ip6 = true;
      p.protocol = frame[ip + 6];
      std::copy(frame.begin() + ip + 8, frame.begin() + ip + 24, p.source.begin());
      std::copy(frame.begin() + ip + 24, frame.begin() + ip + 40, p.destination.begin());
      l4_offset = ip + 40;
    }
  }

  // TCP AND UDP
  unsigned l4_header_length = 0;
  const bool ip_ok = p.ip4 || p.ip6;
  const bool want_tcp = ip_ok && !p.fragment && p.protocol == 6;
  const bool want_udp = ip_ok && !p.fragment && p.protocol == 17;
  if (want_tcp) {
    header_end = l4_offset + 20;
    if (size >= l4_offset + 13) {
      const unsigned data_offset = frame[l4_offset + 12] >> 4;
      if (data_offset < 5)
        malformed = true;
      else
        header_end = l4_offset + 4 * data_offset;
    }
    if (size < header_end) truncated = true;
    if (!truncated && !malformed) {
      p.tcp = true;
      l4_header_length = 4 * (frame[l4_offset + 12] >> 4);
    }
  } else if (want_udp) {
    header_end = l4_offset + 8;
    if (size < header_end) {
      truncated = true;
    } else {
      p.udp = true;
      l4_header_length = 8;
    }
  }
  if (p.tcp || p.udp) {
    p.sport = be16(frame, l4_offset);
    p.dport = be16(frame, l4_offset + 2);
  }

  p.parse_error = truncated || malformed;

  // PAYLOAD WINDOW
  if (!p.parse_error && (p.tcp || p.udp)) {
    p.payload_offset = unsigned(l4_offset + l4_header_length);
    const int64_t l4_payload = int64_t(ip_length) - ip_header_length - l4_header_length;
    p.l4_payload_length = unsigned(std::max<int64_t>(l4_payload, 0));
    const size_t received = size > p.payload_offset ? size - p.payload_offset : 0;
    p.pay_bytes = unsigned(std::min<size_t>({size_t(kWindowBytes), p.l4_payload_length, received}));
    for (unsigned i = 0; i < p.pay_bytes; ++i) p.payload[i] = frame[p.payload_offset + i];
  }

  // RECORD BEAT
  // The earliest reading forms the record once the parser has all it needs
  // (headers, then the valid payload bytes); the latest waits for 32 frame
  // bytes past the L4 header, or TLAST while fewer than 32 payload bytes exist.
  if (p.parse_error && truncated) {
    p.record_beat_min = p.record_beat_max = last_beat;
  } else if (p.tcp || p.udp) {
    const size_t window_end = p.payload_offset + p.pay_bytes;
    p.record_beat_min = p.pay_bytes ? beat_of(window_end - 1) : beat_of(std::max<size_t>(p.payload_offset, 1) - 1);
    const size_t frame_window_end = size_t(p.payload_offset) + kWindowBytes;
    unsigned latest = frame_window_end <= size ? beat_of(frame_window_end - 1) : last_beat;
    if (p.l4_payload_length < kWindowBytes) latest = last_beat;
    p.record_beat_max = latest;
  } else {
    p.record_beat_min = std::min(beat_of(std::min(header_end, size) ? std::min(header_end, size) - 1 : 0), last_beat);
    p.record_beat_max = last_beat;
  }
  p.record_beat_min = std::min(p.record_beat_min, kRecordBeatLimit);
  p.record_beat_max = std::min(p.record_beat_max, kRecordBeatLimit);
  p.record_beat_min = std::min(p.record_beat_min, p.record_beat_max);

  // CLASSES
  const bool key_version = key_v6 ? p.ip6 : p.ip4;
  p.keyed = key_version && !p.parse_error;
  p.no_l4 = p.keyed && !(p.tcp || p.udp);

  // KEY
  if (p.keyed) {
    p.key[0] = p.port;
    p.key[1] = p.protocol;
    std::copy(p.source.begin(), p.source.end(), p.key.begin() + 2);
    std::copy(p.destination.begin(), p.destination.end(), p.key.begin() + 18);
    p.key[34] = uint8_t(p.sport >> 8);
    p.key[35] = uint8_t(p.sport);
    p.key[36] = uint8_t(p.dport >> 8);
    p.key[37] = uint8_t(p.dport);
    p.crc32 = crc32(p.key.data(), p.key.size());
    p.crc32c = crc32c(p.key.data(), p.key.size());
    p.set = uint16_t(p.crc32 & (kSets - 1));
    p.tag = p.crc32c & 0xFFFFFF;
  }

  // KEEP FAULT
  if (keep_fault_beat >= 0) {
    const unsigned beat = unsigned(keep_fault_beat);
    if (beat <= p.record_beat_min)
      p.keep_fault_early = true;
    else if (beat > p.record_beat_max)
      p.keep_fault_late = true;
    else
      p.keep_fault_unsure = true;
  }
  return p;
}

}  // namespace kt
