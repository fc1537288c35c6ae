#include <cstdio>

#include "kt_model.h"

namespace kt {

namespace {

uint64_t field(const Wide &data, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = low + i;
    value |= ((data[bit / 64] >> (bit % 64)) & 1) << i;
  }
  return value;
}

void put(Wide &data, unsigned low, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = low + i;
    const uint64_t mask = uint64_t(1) << (bit % 64);
    if ((value >> i) & 1)
      data[bit / 64] |= mask;
    else
      data[bit / 64] &= ~mask;
  }
}

}  // namespace

bool Stats::operator==(const Stats &other) const {
  return len_mean == other.len_mean && len_var == other.len_var && iat_mean == other.iat_mean &&
         iat_var == other.iat_var;
}

// VERDICT
uint64_t Verdict::pack() const {
  uint64_t data = 0;
  data |= uint64_t(flow & 0x1FFF);
  data |= uint64_t(cls & 0xF) << 13;
  data |= uint64_t(action & 0x3) << 17;
  data |= uint64_t(entropy) << 19;
  data |= uint64_t(seq) << 27;
  data |= uint64_t(flag_feature()) << 43;
  data |= uint64_t(no_program) << 52;
  return data;
}

Verdict Verdict::unpack(uint64_t data) {
  Verdict v;
  v.flow = data & 0x1FFF;
  v.cls = (data >> 13) & 0xF;
  v.action = (data >> 17) & 0x3;
  v.entropy = (data >> 19) & 0xFF;
  v.seq = (data >> 27) & 0xFFFF;
  v.new_flow = (data >> 43) & 1;
  v.victim = (data >> 44) & 1;
  v.exp_phase = (data >> 45) & 1;
  v.entropy_low = (data >> 46) & 1;
  v.entropy_invalid = (data >> 47) & 1;
  v.no_l4 = (data >> 48) & 1;
  v.not_keyed = (data >> 49) & 1;
  v.parse_error = (data >> 50) & 1;
  v.bank = (data >> 51) & 1;
  v.no_program = (data >> 52) & 1;
  return v;
}

uint16_t Verdict::flag_feature() const {
  return uint16_t(new_flow | victim << 1 | exp_phase << 2 | entropy_low << 3 | entropy_invalid << 4 |
                  no_l4 << 5 | not_keyed << 6 | parse_error << 7 | (bank & 1) << 8);
}

// EXPORT
Wide ExportRecord::pack() const {
  Wide data{};
  put(data, 0, 2, uint64_t(reason));
  put(data, 2, 13, flow);
  put(data, 15, 24, tag);
  put(data, 39, 16, count);
  put(data, 55, 32, last);
  put(data, 87, 26, stats.iat_var);
  put(data, 113, 33, stats.iat_mean);
  put(data, 146, 26, stats.len_var);
  put(data, 172, 33, stats.len_mean);
  put(data, 205, 32, op_time);
  put(data, 237, 16, next_seq);
  return data;
}

ExportRecord ExportRecord::unpack(const Wide &data) {
  ExportRecord r;
  r.reason = ExportReason(field(data, 0, 2));
  r.flow = uint16_t(field(data, 2, 13));
  r.tag = uint32_t(field(data, 15, 24));
  r.count = uint16_t(field(data, 39, 16));
  r.last = uint32_t(field(data, 55, 32));
  r.stats.iat_var = uint32_t(field(data, 87, 26));
  r.stats.iat_mean = field(data, 113, 33);
  r.stats.len_var = uint32_t(field(data, 146, 26));
  r.stats.len_mean = field(data, 172, 33);
  r.op_time = uint32_t(field(data, 205, 32));
  r.next_seq = uint16_t(field(data, 237, 16));
  return r;
}

bool ExportRecord::operator==(const ExportRecord &other) const {
  return pack() == other.pack();
}

std::string ExportRecord::text() const {
  char buffer[256];
  std::snprintf(buffer, sizeof buffer,
                "reason %u flow %u tag 0x%06x count %u last %u len %09llx/%07x iat %09llx/%07x "
                "op_time %u next_seq %u",
                unsigned(reason), flow, tag, count, last, (unsigned long long)stats.len_mean,
                stats.len_var, (unsigned long long)stats.iat_mean, stats.iat_var, op_time, next_seq);
  return buffer;
}

// TREE
uint32_t Node::word() const {
  return uint32_t(leaf) << 31 | uint32_t(fsel & 0xF) << 16 | thr;
}

Node Node::from_word(uint32_t word) {
  Node n;
  n.leaf = (word >> 31) & 1;
  n.fsel = (word >> 16) & 0xF;
  n.thr = word & 0xFFFF;
  return n;
}

TreeResult tree_walk(const std::array<Node, kNodes> &bank, const std::array<bool, kNodes> &written,
                     const std::array<uint16_t, kFeatures> &features) {
  TreeResult result;
  unsigned position = 0;
  for (unsigned level = 0; level < kLevels; ++level) {
    const unsigned index = (1u << level) - 1 + position;
    result.path.push_back(uint8_t(index));
    if (!written[index]) {
      result.known = false;
      return result;
    }
    const Node &node = bank[index];
    if (node.leaf || level == kLevels - 1) {
      result.cls = node.thr & 0xF;
      result.action = (node.thr >> 4) & 0x3;
      return result;
    }
    position = 2 * position + (features[node.fsel] >= node.thr ? 1 : 0);
  }
  return result;
}

}  // namespace kt
