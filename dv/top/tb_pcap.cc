#include "tb_pcap.h"

#include <cstdio>
#include <fstream>
#include <sstream>
#include <stdexcept>

namespace tb {

namespace {

uint32_t read32(const uint8_t *data, bool swap) {
  const uint32_t value = uint32_t(data[0]) | uint32_t(data[1]) << 8 | uint32_t(data[2]) << 16 |
                         uint32_t(data[3]) << 24;
  if (!swap) return value;
  return (value >> 24) | ((value >> 8) & 0xFF00) | ((value << 8) & 0xFF0000) | (value << 24);
}

std::vector<uint8_t> slurp(const std::string &path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) throw std::runtime_error("cannot open " + path);
  return std::vector<uint8_t>(std::istreambuf_iterator<char>(file), {});
}

void apply_meta(std::vector<Frame> &frames, const std::string &path) {
  std::ifstream file(path);
  if (!file) return;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream words(line);
    size_t index = 0;
    if (!(words >> index)) continue;
    if (index >= frames.size()) throw std::runtime_error(path + ": frame index out of range");
    Frame &frame = frames[index];
    std::string word;
    while (words >> word) {
      const size_t equal = word.find('=');
      if (equal == std::string::npos) throw std::runtime_error(path + ": bad field " + word);
      const std::string key = word.substr(0, equal);
      const std::string value = word.substr(equal + 1);
      if (key == "port") {
        frame.port = uint8_t(std::stoul(value, nullptr, 0) & 3);
      } else if (key == "keep_beat") {
        frame.keep_beat = int(std::stoul(value, nullptr, 0));
      } else if (key == "keep") {
        frame.keep_value = uint32_t(std::stoul(value, nullptr, 0));
      } else if (key == "label") {
        frame.label = value;
      } else {
        throw std::runtime_error(path + ": unknown field " + key);
      }
    }
  }
}

}  // namespace

std::vector<Frame> read_pcap(const std::string &path) {
  const std::vector<uint8_t> data = slurp(path);
  if (data.size() < 24) throw std::runtime_error(path + ": short pcap header");

  // MAGIC: micro or nanosecond stamps, either byte order
  const uint32_t magic = read32(data.data(), false);
  bool swap = false;
  bool nano = false;
  if (magic == 0xA1B2C3D4) {
  } else if (magic == 0xA1B23C4D) {
    nano = true;
  } else if (magic == 0xD4C3B2A1) {
    swap = true;
  } else if (magic == 0x4D3CB2A1) {
    swap = true;
    nano = true;
  } else {
    throw std::runtime_error(path + ": not a pcap file");
  }
  if (read32(data.data() + 20, swap) != 1) throw std::runtime_error(path + ": link type is not Ethernet");

  // RECORDS
  std::vector<Frame> frames;
  size_t offset = 24;
  while (offset + 16 <= data.size()) {
    const uint64_t seconds = read32(data.data() + offset, swap);
    const uint64_t fraction = read32(data.data() + offset + 4, swap);
    const uint32_t captured = read32(data.data() + offset + 8, swap);
    offset += 16;
    if (offset + captured > data.size()) throw std::runtime_error(path + ": cut record");
    if (captured == 0) throw std::runtime_error(path + ": empty record");
    Frame frame;
    frame.bytes.assign(data.begin() + long(offset), data.begin() + long(offset + captured));
    frame.time_ns = seconds * 1000000000ull + (nano ? fraction : fraction * 1000ull);
    frames.push_back(std::move(frame));
    offset += captured;
  }
  if (offset != data.size()) throw std::runtime_error(path + ": trailing bytes");

  const std::string stem = path.substr(0, path.size() - (path.size() > 5 ? 5 : 0));
  apply_meta(frames, stem + ".meta");
  return frames;
}

uint32_t legal_keep(const Frame &frame, unsigned beat) {
  const size_t remaining = frame.bytes.size() - size_t(beat) * 32;
  if (remaining >= 32) return 0xFFFFFFFFu;
  return (1u << remaining) - 1;
}

bool keep_is_legal(const Frame &frame, unsigned beat, uint32_t keep) {
  if (beat + 1 < frame.beats()) return keep == 0xFFFFFFFFu;
  if (keep == 0) return false;
  return (keep & (keep + 1)) == 0;
}

}  // namespace tb
