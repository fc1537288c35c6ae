#include <algorithm>
#include <cstdint>
#include <random>
#include <vector>

#include "ka_frames.h"
#include "ka_model.h"
#include "svdpi.h"

namespace {

std::vector<ka::frames::Spec> specs;
std::vector<std::vector<uint8_t>> frames;
std::mt19937_64 rng;

unsigned draw(unsigned low, unsigned high) { return std::uniform_int_distribution<unsigned>(low, high)(rng); }

ka::Address random_address(bool ipv6) {
  if (!ipv6) return ka::Address::ipv4(uint32_t(rng()));
  return {rng(), rng()};
}

// An IP key of any L4 state that a frame can carry
ka::Key random_key() {
  ka::Key key;
  key.kind = ka::FrameKind::ip;
  key.port = uint8_t(draw(0, 3));
  key.ipv6 = draw(0, 1);
  key.saddr = random_address(key.ipv6);
  key.daddr = random_address(key.ipv6);
  switch (draw(0, 5)) {
    case 0: key.proto = uint8_t(draw(0, 255)); break;
    case 1: key.proto = 17; break;
    default: key.proto = 6; break;
  }
  if (key.proto == 0 || key.proto == 43 || key.proto == 44 || key.proto == 60) key.proto = 6;
  if (key.proto == 6 || key.proto == 17) {
    key.l4 = ka::L4State::present;
    key.sport = uint16_t(draw(0, 1) ? draw(0, 65535) : draw(0, 3) * 21845);
    key.dport = uint16_t(draw(0, 65535));
  } else {
    key.l4 = ka::L4State::absent;
  }
  return key;
}

// Two VLAN tags, IPv6, 56 bytes of extension headers and TCP with 40 bytes of options
ka::frames::Spec deepest() {
  ka::frames::Spec spec;
  spec.vlans = {0x88A8, 0x8100};
  spec.ipv6 = true;
  spec.proto = 6;
  spec.saddr = {0x20010DB8AAAA0000ull, 0x1111};
  spec.daddr = {0x20010DB8BBBB0000ull, 0x2222};
  spec.sport = 1234;
  spec.dport = 443;
  spec.extensions = {{0, 16, 0}, {43, 16, 0}, {44, 8, 0}, {60, 16, 0}};
  spec.tcp_options = 40;
  spec.payload = 64;
  spec.label = "deepest";
  return spec;
}

}  // namespace

// Builds the frame list and returns its length. Frame 0 is the deepest
// header stack and frame 1 a 60-byte IPv4 TCP frame, then the parser's cases
// and random keys in a shuffled order.
extern "C" int ka_key_make_frames(int seed, int random_count) {
  rng.seed(uint64_t(seed) * 0x9E3779B97F4A7C15ull + 1);
  specs.clear();
  specs.push_back(deepest());
  ka::frames::Spec small;
  small.saddr = ka::Address::ipv4(0x0A000001);
  small.daddr = ka::Address::ipv4(0x0A000002);
  small.sport = 1000;
  small.dport = 80;
  small.payload = 0;
  small.label = "v4_tcp_60";
  specs.push_back(small);
  std::vector<ka::frames::Spec> rest = ka::frames::parser_cases(rng);
  for (int i = 0; i < random_count; ++i) {
    ka::Key key = random_key();
    ka::frames::Spec spec = ka::frames::spec_for_key(key, rng);
    spec.payload = draw(0, 1) ? draw(0, 40) : draw(0, 400);
    rest.push_back(spec);
  }
  std::shuffle(rest.begin(), rest.end(), rng);
  specs.insert(specs.end(), rest.begin(), rest.end());
  frames.clear();
  for (const auto &spec : specs) frames.push_back(ka::frames::build(spec));
  return int(frames.size());
}

extern "C" int ka_key_frame_len(int index) { return int(frames.at(size_t(index)).size()); }

extern "C" int ka_key_frame_byte(int index, int offset) { return frames.at(size_t(index)).at(size_t(offset)); }

extern "C" const char *ka_key_frame_label(int index) { return specs.at(size_t(index)).label.c_str(); }

extern "C" int ka_key_frame_port(int index) { return specs.at(size_t(index)).port & 3; }

// The key and kind of a frame, the key as kt_full_key_t with chunk 0 on top.
// A keep fault ends the frame at the start of its beat (-1 for none).
extern "C" void ka_key_expect(int index, int tuser, int port_mode, int keep_fault_beat, svBitVecVal *key,
                              int *kind) {
  const ka::Key model = ka::frame_key(frames.at(size_t(index)), keep_fault_beat, uint8_t(tuser), port_mode != 0);
  const auto chunks = model.chunks();
  for (unsigned word = 0; word < (ka::kChunks * 16 + 31) / 32; ++word) key[word] = 0;
  for (unsigned chunk = 0; chunk < ka::kChunks; ++chunk) {
    const unsigned lsb = 16 * (ka::kChunks - 1 - chunk);
    key[lsb / 32] |= uint32_t(chunks[chunk]) << (lsb % 32);
  }
  *kind = int(model.kind);
}
