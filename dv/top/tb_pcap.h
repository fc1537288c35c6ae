#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace tb {

// One frame as the receive source sends it
struct Frame {
  std::vector<uint8_t> bytes;
  uint64_t time_ns = 0;     // pcap timestamp
  uint8_t port = 0;         // TUSER of the first beat
  int keep_beat = -1;       // beat with a forced keep value, -1 for none
  uint32_t keep_value = 0;  // the forced keep value
  std::string label;

  unsigned beats() const { return unsigned((bytes.size() + 31) / 32); }
};

// Frames of NAME.pcap, with NAME.meta applied when present. Throws on error.
std::vector<Frame> read_pcap(const std::string &path);

// The keep value a beat carries without a forced fault
uint32_t legal_keep(const Frame &frame, unsigned beat);

// Whether a keep value is legal for this beat (full, or 2^n - 1 on the last)
bool keep_is_legal(const Frame &frame, unsigned beat, uint32_t keep);

}  // namespace tb
