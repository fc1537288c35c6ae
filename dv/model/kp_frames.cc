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

uint16_t flow_set(const FlowId &flow) { return make_record(ipv4_frame(flow, 64), 0, 0, 0).set; }
uint32_t flow_tag(const FlowId &flow) { return make_record(ipv4_frame(flow, 64), 0, 0, 0).tag; }

std::vector<FlowId> flows_in_set(uint16_t set, unsigned count, uint16_t first_port) {
  std::vector<FlowId> flows;
  std::vector<uint32_t> tags;
  FlowId flow;
  for (uint32_t source = 0x0A000001; flows.size() < count; ++source) {
    flow.source = source;
    for (uint32_t port = first_port; port <= 0xFFFF && flows.size() < count; ++port) {
      flow.sport = uint16_t(port);
      const Record record = make_record(ipv4_frame(flow, 64), 0, 0, 0);
      if (record.set != set) continue;
      if (std::find(tags.begin(), tags.end(), record.tag) != tags.end()) continue;
      tags.push_back(record.tag);
      flows.push_back(flow);
    }
  }
  return flows;
}

}  // namespace kp
