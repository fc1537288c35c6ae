#include "kp_frames.h"

#include <algorithm>
#include <stdexcept>

#include "kp_model.h"

namespace kp {

namespace {

void put16(std::vector<uint8_t> &frame, size_t at, unsigned value) {
  frame[at] = uint8_t(value >> 8);
  frame[at + 1] = uint8_t(value);
}

void put32(std::vector<uint8_t> &frame, size_t at, uint32_t value) {
  put16(frame, at, value >> 16);
  put16(frame, at + 2, value & 0xFFFF);
}

std::vector<uint8_t> ethernet(unsigned length, unsigned ethertype) {
  if (length < 60) throw std::invalid_argument("frame below 60 bytes");
  std::vector<uint8_t> frame(length);
  for (size_t i = 0; i < frame.size(); ++i) frame[i] = uint8_t(i * 7 + 3);
  const uint8_t macs[12] = {0x02, 0, 0, 0, 0, 0x01, 0x02, 0, 0, 0, 0, 0x02};
  std::copy(macs, macs + 12, frame.begin());
  put16(frame, 12, ethertype);
  return frame;
}

void l4_header(std::vector<uint8_t> &frame, size_t at, const FlowId &flow, unsigned l4_length) {
  put16(frame, at, flow.sport);
  put16(frame, at + 2, flow.dport);
  if (flow.protocol == 17) {
    put16(frame, at + 4, std::min(l4_length, 0xFFFFu));
    put16(frame, at + 6, 0);
  } else if (flow.protocol == 6) {
    put32(frame, at + 4, 1);
    put32(frame, at + 8, 0);
    frame[at + 12] = 0x50;
    frame[at + 13] = 0x10;
    put16(frame, at + 14, 0xFFFF);
    put32(frame, at + 16, 0);
  }
}

}  // namespace

std::vector<uint8_t> ipv4_frame(const FlowId &flow, unsigned length) {
  std::vector<uint8_t> frame = ethernet(length, 0x0800);
  const unsigned total = std::min(length - 14, 0xFFFFu);
  frame[14] = 0x45;
  frame[15] = 0;
  put16(frame, 16, total);
  put16(frame, 18, 0x1234);
  put16(frame, 20, 0x4000);
  frame[22] = 64;
  frame[23] = flow.protocol;
  put16(frame, 24, 0);
  put32(frame, 26, flow.source);
  put32(frame, 30, flow.destination);
  l4_header(frame, 34, flow, total - 20);
  return frame;
}

std::vector<uint8_t> ipv6_frame(const FlowId &flow, unsigned length) {
  std::vector<uint8_t> frame = ethernet(std::max(length, 80u), 0x86DD);
  const unsigned payload = std::min(unsigned(frame.size()) - 54, 0xFFFFu);
  put32(frame, 14, 0x60000000);
  put16(frame, 18, payload);
  frame[20] = flow.protocol;
  frame[21] = 64;
  for (unsigned i = 0; i < 16; ++i) frame[22 + i] = frame[38 + i] = 0;
  put32(frame, 22, 0x20010DB8);
  put32(frame, 34, flow.source);
  put32(frame, 38, 0x20010DB8);
  put32(frame, 50, flow.destination);
  l4_header(frame, 54, flow, payload);
  return frame;
}

std::vector<uint8_t> non_ip_frame(unsigned length, uint8_t fill) {
  std::vector<uint8_t> frame = ethernet(length, 0x88B5);
  for (size_t i = 14; i < frame.size(); ++i) frame[i] = uint8_t(fill + i);
  return frame;
}

std::array<uint16_t, 2> flow_sets(const FlowId &flow) { return make_record(ipv4_frame(flow, 64), 0, 0, 0).sets; }
uint32_t flow_tag(const FlowId &flow) { return make_record(ipv4_frame(flow, 64), 0, 0, 0).tag; }

std::vector<FlowId> flows_in_set(unsigned sub_table, uint16_t set, unsigned count, uint16_t first_port) {
  std::vector<FlowId> flows;
  std::vector<uint32_t> tags;
  FlowId flow;
  for (uint32_t source = 0x0A000001; flows.size() < count; ++source) {
    flow.source = source;
    for (uint32_t port = first_port; port <= 0xFFFF && flows.size() < count; ++port) {
      flow.sport = uint16_t(port);
      const Record record = make_record(ipv4_frame(flow, 64), 0, 0, 0);
      if (record.sets[sub_table] != set) continue;
      if (std::find(tags.begin(), tags.end(), record.tag) != tags.end()) continue;
      tags.push_back(record.tag);
      flows.push_back(flow);
    }
  }
  return flows;
}

namespace {

// Flow fields that the solver may change, as bit positions
constexpr unsigned kFieldBits = 92;  // source 32, destination 32, source port 12, destination port 16

FlowId flip(FlowId flow, unsigned bit) {
  if (bit < 32) flow.source ^= 1u << bit;
  else if (bit < 64) flow.destination ^= 1u << (bit - 32);
  else if (bit < 76) flow.sport = uint16_t(flow.sport ^ (1u << (bit - 64)));
  else flow.dport = uint16_t(flow.dport ^ (1u << (bit - 76)));
  return flow;
}

// Sets in bits 21:0, tag in bits 45:22
uint64_t key_bits(const FlowId &flow) {
  const Record record = make_record(ipv4_frame(flow, 64), 0, 0, 0);
  return uint64_t(record.sets[0]) | uint64_t(record.sets[1]) << kSetBits | uint64_t(record.tag) << (2 * kSetBits);
}

struct Row {
  uint64_t effect = 0;
  std::array<uint64_t, 2> fields{};
};

}  // namespace

std::vector<FlowId> flows_in_sets(uint16_t set0, uint16_t set1, unsigned count, const FlowId &base) {
  constexpr unsigned kSetMask = (1u << (2 * kSetBits)) - 1;
  const uint64_t origin = key_bits(base);

  // Elimination on the set bits; rows that leave the sets alone form the null space
  std::array<Row, 2 * kSetBits> pivots{};
  std::array<bool, 2 * kSetBits> used{};
  std::vector<Row> null_rows;
  auto reduce = [&](Row &row) {
    for (int b = 2 * kSetBits - 1; b >= 0; --b)
      if (((row.effect >> b) & 1) && used[b]) {
        row.effect ^= pivots[b].effect;
        row.fields[0] ^= pivots[b].fields[0];
        row.fields[1] ^= pivots[b].fields[1];
      }
  };
  for (unsigned bit = 0; bit < kFieldBits; ++bit) {
    Row row;
    row.effect = key_bits(flip(base, bit)) ^ origin;
    row.fields[bit / 64] = uint64_t(1) << (bit % 64);
    reduce(row);
    if (!(row.effect & kSetMask)) {
      null_rows.push_back(row);
      continue;
    }
    int top = 2 * kSetBits - 1;
    while (!((row.effect >> top) & 1)) --top;
    pivots[top] = row;
    used[top] = true;
  }
  Row target;
  target.effect = ((uint64_t(set0) | uint64_t(set1) << kSetBits) ^ origin) & kSetMask;
  reduce(target);
  if (target.effect & kSetMask) throw std::runtime_error("no flow reaches the asked sets");

  // Particular solution plus combinations of the null space, which change the tag
  auto apply = [&](const std::array<uint64_t, 2> &fields) {
    FlowId flow = base;
    for (unsigned bit = 0; bit < kFieldBits; ++bit)
      if ((fields[bit / 64] >> (bit % 64)) & 1) flow = flip(flow, bit);
    return flow;
  };
  std::vector<FlowId> flows;
  std::vector<uint32_t> tags;
  uint64_t draw = 0x9E3779B97F4A7C15ull;
  for (unsigned attempt = 0; flows.size() < count && attempt < 64 * count + 64; ++attempt) {
    std::array<uint64_t, 2> fields = target.fields;
    for (const Row &row : null_rows) {
      draw = draw * 6364136223846793005ull + 1442695040888963407ull;
      if (draw >> 63) {
        fields[0] ^= row.fields[0];
        fields[1] ^= row.fields[1];
      }
    }
    const FlowId flow = apply(fields);
    const Record record = make_record(ipv4_frame(flow, 64), 0, 0, 0);
    if (record.sets[0] != set0 || record.sets[1] != set1) throw std::runtime_error("solved flow misses its sets");
    if (std::find(tags.begin(), tags.end(), record.tag) != tags.end()) continue;
    tags.push_back(record.tag);
    flows.push_back(flow);
  }
  if (flows.size() < count) throw std::runtime_error("too few distinct tags in the asked sets");
  return flows;
}

}  // namespace kp
