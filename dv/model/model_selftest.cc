#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "kt_entropy.h"
#include "kt_model.h"
#include "kt_stats.h"

using namespace kt;

namespace {

int failures = 0;
int checks = 0;

void check(bool ok, const std::string &what) {
  ++checks;
  if (!ok) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

template <class A, class B>
void expect_equal(const A &got, const B &want, const std::string &what) {
  const bool ok = uint64_t(got) == uint64_t(want);
  ++checks;
  if (!ok) {
    ++failures;
    std::printf("FAIL %s: got 0x%llx, want 0x%llx\n", what.c_str(), (unsigned long long)got,
                (unsigned long long)want);
  }
}

void section(const char *name) { std::printf("-- %s\n", name); }

// FRAME BUILDING
using Bytes = std::vector<uint8_t>;

void append(Bytes &frame, std::initializer_list<int> bytes) {
  for (int b : bytes) frame.push_back(uint8_t(b));
}

void append16(Bytes &frame, unsigned value) { append(frame, {int(value >> 8), int(value & 0xFF)}); }

Bytes ethernet(unsigned type) {
  Bytes f = {0x02, 0, 0, 0, 0, 1, 0x02, 0, 0, 0, 0, 2};
  append16(f, type);
  return f;
}

void ipv4(Bytes &f, unsigned ihl, unsigned total, unsigned fragment, unsigned protocol,
          std::initializer_list<int> source, std::initializer_list<int> destination) {
  append(f, {int(0x40 | ihl), 0});
  append16(f, total);
  append(f, {0x12, 0x34});
  append16(f, fragment);
  append(f, {64, int(protocol), 0, 0});
  append(f, source);
  append(f, destination);
  for (unsigned i = 5; i < ihl; ++i) append(f, {1, 1, 1, 1});  // NOP options
}

void tcp(Bytes &f, unsigned sport, unsigned dport, unsigned data_offset) {
  append16(f, sport);
  append16(f, dport);
  append(f, {0, 0, 0, 1, 0, 0, 0, 0});
  append(f, {int(data_offset << 4), 0x18, 0xFF, 0xFF, 0, 0, 0, 0});
  for (unsigned i = 5; i < data_offset; ++i) append(f, {1, 1, 1, 1});
}

void udp(Bytes &f, unsigned sport, unsigned dport, unsigned length) {
  append16(f, sport);
  append16(f, dport);
  append16(f, length);
  append(f, {0, 0});
}

void fill(Bytes &f, unsigned count, uint8_t first) {
  for (unsigned i = 0; i < count; ++i) f.push_back(uint8_t(first + i));
}

Bytes key_bytes(unsigned port, unsigned protocol, const Bytes &source, const Bytes &destination,
                unsigned sport, unsigned dport) {
  Bytes k = {uint8_t(port), uint8_t(protocol)};
  for (size_t i = source.size(); i < 16; ++i) k.push_back(0);
  k.insert(k.end(), source.begin(), source.end());
  for (size_t i = destination.size(); i < 16; ++i) k.push_back(0);
  k.insert(k.end(), destination.begin(), destination.end());
  append16(k, sport);
  append16(k, dport);
  return k;
}

void check_key(const Parsed &p, const Bytes &want, const std::string &what) {
  check(Bytes(p.key.begin(), p.key.end()) == want, what + " key bytes");
}

// Frames used in more than one test
Bytes frame_tcp_options() {
  Bytes f = ethernet(0x0800);
  ipv4(f, 6, 24 + 32 + 40, 0, 6, {10, 0, 0, 1}, {192, 168, 1, 2});
  tcp(f, 1234, 80, 8);
  fill(f, 40, 0xA0);
  return f;
}

Bytes frame_udp(unsigned payload, unsigned sport, unsigned dport, uint8_t first = 0x30) {
  Bytes f = ethernet(0x0800);
  ipv4(f, 5, 20 + 8 + payload, 0, 17, {10, 1, 0, 1}, {10, 1, 0, 2});
  udp(f, sport, dport, 8 + payload);
  fill(f, payload, first);
  while (f.size() < 60) f.push_back(0);
  return f;
}

// CRC
void test_crc() {
  section("crc");
  const char *text = "123456789";
  expect_equal(crc32(reinterpret_cast<const uint8_t *>(text), 9), 0xCBF43926u, "CRC-32 of 123456789");
  expect_equal(crc32c(reinterpret_cast<const uint8_t *>(text), 9), 0xE3069283u, "CRC-32C of 123456789");
  expect_equal(crc32(nullptr, 0), 0u, "CRC-32 of nothing");
}

// PARSER
void test_parser() {
  section("parser");

  // IPv4 and TCP, both with options
  {
    const Bytes f = frame_tcp_options();
    const Parsed p = Model::parse_only(f);
    check(p.ip4 && p.tcp && p.keyed && !p.no_l4 && !p.parse_error, "tcp options: classes");
    expect_equal(p.protocol, 6, "tcp options: protocol");
    expect_equal(p.sport, 1234, "tcp options: sport");
    expect_equal(p.dport, 80, "tcp options: dport");
    expect_equal(p.length, 96, "tcp options: length sample");
    expect_equal(p.payload_offset, 70, "tcp options: payload offset");
    expect_equal(p.l4_payload_length, 40, "tcp options: L4 payload length");
    expect_equal(p.pay_bytes, 32, "tcp options: pay_bytes");
    expect_equal(p.payload[0], 0xA0, "tcp options: payload byte 0");
    expect_equal(p.payload[31], 0xBF, "tcp options: payload byte 31");
    check_key(p, key_bytes(0, 6, {10, 0, 0, 1}, {192, 168, 1, 2}, 1234, 80), "tcp options");
    expect_equal(p.crc32, 0x6DADEB5Au, "tcp options: CRC-32 of key (zlib)");
    expect_equal(p.set, 0x35A, "tcp options: set");
    expect_equal(p.tag, 0x774C0B, "tcp options: tag");
    expect_equal(p.record_beat_min, 3, "tcp options: record beat");
    expect_equal(p.record_beat_max, 3, "tcp options: record beat, latest");

    const Parsed v6key = Model::parse_only(f, 0, false, true);
    check(!v6key.keyed && !v6key.parse_error && !v6key.no_l4, "tcp options: not keyed under IPv6 keys");
    expect_equal(v6key.pay_bytes, 32, "tcp options: not keyed keeps its payload");
  }

  // one VLAN tag, UDP, 4x25G port in the key
  {
    Bytes f = ethernet(0x8100);
    append(f, {0x00, 0x05});
    append16(f, 0x0800);
    ipv4(f, 5, 20 + 8 + 5, 0, 17, {172, 16, 0, 5}, {172, 16, 0, 9});
    udp(f, 5353, 53, 13);
    fill(f, 5, 0x61);
    while (f.size() < 64) f.push_back(0xEE);
    const Parsed p = Model::parse_only(f, 2, true, false);
    check(p.keyed && p.udp && p.vlans == 1, "vlan: keyed UDP behind one tag");
    expect_equal(p.port, 2, "vlan: port");
    expect_equal(p.length, 33, "vlan: length sample");
    expect_equal(p.pay_bytes, 5, "vlan: pay_bytes stops at the L4 length");
    expect_equal(p.payload[4], 0x65, "vlan: last payload byte");
    expect_equal(p.payload[5], 0, "vlan: padding is not payload");
    check_key(p, key_bytes(2, 17, {172, 16, 0, 5}, {172, 16, 0, 9}, 5353, 53), "vlan");
    expect_equal(p.set, 0x6B4, "vlan: set");
    expect_equal(p.tag, 0xA442C0, "vlan: tag");
    const Parsed port0 = Model::parse_only(f, 2, false, false);
    expect_equal(port0.key[0], 0, "vlan: 1x100G puts port 0 in the key");
  }

  // two tags keyed, a third tag is non-IP
  {
    Bytes f = ethernet(0x88A8);
    append(f, {0, 1});
    append16(f, 0x8100);
    append(f, {0, 2});
    append16(f, 0x0800);
    ipv4(f, 5, 20 + 8, 0, 17, {1, 2, 3, 4}, {5, 6, 7, 8});
    udp(f, 1, 2, 8);
    const Parsed two = Model::parse_only(f);
    check(two.keyed && two.udp && two.vlans == 2, "two tags: keyed");
    expect_equal(two.pay_bytes, 0, "two tags: no payload");

    Bytes g = ethernet(0x8100);
    append(g, {0, 1});
    append16(g, 0x8100);
    append(g, {0, 2});
    append16(g, 0x8100);
    append(g, {0, 3});
    append16(g, 0x0800);
    fill(g, 40, 0);
    const Parsed three = Model::parse_only(g);
    check(!three.keyed && !three.parse_error && !three.ip4, "three tags: non-IP, no error");
    expect_equal(three.length, 0, "three tags: length sample zero");
    expect_equal(three.protocol, 0, "three tags: protocol zero");
  }

  // IPv6 and UDP
  {
    Bytes f = ethernet(0x86DD);
    append(f, {0x60, 0, 0, 0});
    append16(f, 8 + 20);
    append(f, {17, 64});
    const Bytes source = {0x20, 0x01, 0x0D, 0xB8, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1};
    const Bytes destination = {0x20, 0x01, 0x0D, 0xB8, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 2};
    f.insert(f.end(), source.begin(), source.end());
    f.insert(f.end(), destination.begin(), destination.end());
    udp(f, 40000, 4789, 28);
    fill(f, 20, 0x10);
    const Parsed p = Model::parse_only(f, 0, false, true);
    check(p.ip6 && p.udp && p.keyed, "ipv6 udp: keyed under IPv6 keys");
    expect_equal(p.length, 68, "ipv6 udp: length sample");
    expect_equal(p.pay_bytes, 20, "ipv6 udp: pay_bytes");
    check_key(p, key_bytes(0, 17, source, destination, 40000, 4789), "ipv6 udp");
    expect_equal(p.set, 0x21F, "ipv6 udp: set");
    expect_equal(p.tag, 0x100BEA, "ipv6 udp: tag");
    const Parsed v4 = Model::parse_only(f, 0, false, false);
    check(!v4.keyed && !v4.parse_error, "ipv6 udp: not keyed under IPv4 keys");

    // payload length saturating the sample
    Bytes big = f;
    big[14 + 4] = 0xFF;
    big[14 + 5] = 0xF0;
    const Parsed s = Model::parse_only(big, 0, false, true);
    check(s.length_saturated, "ipv6 jumbo length: saturation flagged");
    expect_equal(s.length, 0xFFFF, "ipv6 jumbo length: sample saturates");
    expect_equal(s.pay_bytes, 20, "ipv6 jumbo length: payload limited by the frame");

    // next header other than 6 or 17
    Bytes other = f;
    other[14 + 6] = 0;  // hop-by-hop
    const Parsed n = Model::parse_only(other, 0, false, true);
    check(n.keyed && n.no_l4 && n.pay_bytes == 0 && n.sport == 0, "ipv6 extension: no-L4");
  }

  // truncated inside the TCP header
  {
    Bytes f = ethernet(0x0800);
    ipv4(f, 5, 20 + 20 + 10, 0, 6, {10, 0, 0, 1}, {10, 0, 0, 2});
    tcp(f, 1000, 2000, 5);
    f.resize(14 + 20 + 10);
    const Parsed p = Model::parse_only(f);
    check(p.parse_error && !p.keyed && !p.no_l4, "truncated tcp: parse error, not keyed");
    expect_equal(p.length, 50, "truncated tcp: length sample from the IP header");
    expect_equal(p.sport, 0, "truncated tcp: no sport");
    expect_equal(p.pay_bytes, 0, "truncated tcp: no payload");
    expect_equal(p.protocol, 6, "truncated tcp: protocol from the complete IP header");

    Bytes g = ethernet(0x0800);
    append(g, {0x45, 0});
    const Parsed q = Model::parse_only(g);
    check(q.parse_error, "frame ending before the IP length: parse error");
    expect_equal(q.length, 0, "frame ending before the IP length: sample zero");

    const Bytes short_frame = {1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 0x08};
    check(Model::parse_only(short_frame).parse_error, "13-byte frame: parse error");
  }

  // UDP with two payload bytes padded to 60
  {
    const Bytes f = frame_udp(2, 7, 9, 0xC3);
    expect_equal(f.size(), 60, "padded udp: frame size");
    const Parsed p = Model::parse_only(f);
    check(p.keyed && p.udp, "padded udp: keyed");
    expect_equal(p.length, 30, "padded udp: length sample");
    expect_equal(p.pay_bytes, 2, "padded udp: 2 valid payload bytes");
    expect_equal(p.payload[0], 0xC3, "padded udp: payload byte 0");
    expect_equal(p.payload[1], 0xC4, "padded udp: payload byte 1");
    expect_equal(p.payload[2], 0, "padded udp: padding not in the window");
  }

  // header errors and no-L4 cases
  {
    Bytes ihl = ethernet(0x0800);
    ipv4(ihl, 5, 40, 0, 6, {1, 1, 1, 1}, {2, 2, 2, 2});
    ihl[14] = 0x44;
    fill(ihl, 20, 0);
    check(Model::parse_only(ihl).parse_error, "IHL 4: parse error");

    Bytes version = ethernet(0x0800);
    ipv4(version, 5, 40, 0, 6, {1, 1, 1, 1}, {2, 2, 2, 2});
    version[14] = 0x65;
    fill(version, 20, 0);
    const Parsed v = Model::parse_only(version);
    check(v.parse_error && !v.keyed, "version 6 behind ethertype IPv4: parse error");

    Bytes offset = ethernet(0x0800);
    ipv4(offset, 5, 40, 0, 6, {1, 1, 1, 1}, {2, 2, 2, 2});
    tcp(offset, 1, 2, 5);
    offset[14 + 20 + 12] = 0x40;
    check(Model::parse_only(offset).parse_error, "TCP data offset 4: parse error");

    Bytes fragment = ethernet(0x0800);
    ipv4(fragment, 5, 20 + 24, 0x0003, 6, {10, 0, 0, 1}, {10, 0, 0, 2});
    fill(fragment, 24, 0x55);
    const Parsed fr = Model::parse_only(fragment);
    check(fr.keyed && fr.no_l4 && fr.fragment && !fr.parse_error, "non-first fragment: no-L4");
    expect_equal(fr.pay_bytes, 0, "non-first fragment: no payload");
    check_key(fr, key_bytes(0, 6, {10, 0, 0, 1}, {10, 0, 0, 2}, 0, 0), "non-first fragment");
    expect_equal(fr.set, 0x1F4, "non-first fragment: set");
    expect_equal(fr.tag, 0x95C7F7, "non-first fragment: tag");

    Bytes first = ethernet(0x0800);
    ipv4(first, 5, 20 + 28, 0x2000, 17, {10, 0, 0, 1}, {10, 0, 0, 2});
    udp(first, 3, 4, 28);
    fill(first, 20, 0);
    check(Model::parse_only(first).udp, "first fragment (MF set): UDP parsed");

    Bytes arp = ethernet(0x0806);
    fill(arp, 46, 0);
    const Parsed a = Model::parse_only(arp);
    check(!a.keyed && !a.parse_error && a.length == 0, "ARP: non-IP");
  }

  // keep faults against the record beat
  {
    Bytes f = ethernet(0x0800);
    ipv4(f, 5, 20 + 20 + 200, 0, 6, {10, 0, 0, 1}, {10, 0, 0, 2});
    tcp(f, 1, 2, 5);
    fill(f, 200, 0);
    // payload starts at 54, its 32nd byte (85) lies in beat 2
    const Parsed early = parse_frame(f, 2, 0, false, false);
    check(early.keep_fault_early, "keep fault in the record beat: early");
    const Parsed late = parse_frame(f, 3, 0, false, false);
    check(late.keep_fault_late, "keep fault after the record beat: late");
    const Parsed none = parse_frame(f, -1, 0, false, false);
    check(!none.keep_fault_early && !none.keep_fault_late && !none.keep_fault_unsure, "no keep fault");
  }
}

// ENTROPY
std::array<uint8_t, 32> pattern(uint8_t byte) {
  std::array<uint8_t, 32> p;
  p.fill(byte);
  return p;
}

void test_entropy() {
  section("entropy");
  struct Example {
    uint8_t byte;
    uint16_t n4;
    uint16_t n8;
  };
  const Example examples[] = {{0x00, 0x0000, 0x0000},
                              {0xFF, 0x0000, 0x0000},
                              {0x55, 0x2492, 0x0204},
                              {0x33, 0x6DB2, 0x060C},
                              {0x17, 0xFFDE, 0x7BD0}};
  for (const Example &e : examples) {
    char name[64];
    std::snprintf(name, sizeof name, "entropy of 0x%02x pattern", e.byte);
    expect_equal(entropy_estimate(pattern(e.byte), 8, 0, 4, 0).value, e.n4, std::string(name) + ", n 4");
    expect_equal(entropy_estimate(pattern(e.byte), 8, 0, 8, 0).value, e.n8, std::string(name) + ", n 8");
  }

  const EntropyResult short_payload = entropy_estimate(pattern(0x17), 7, 0, 4, 0x8000);
  check(short_payload.invalid && short_payload.value == 0xFFFF && !short_payload.low,
        "entropy: 7 bytes are short of 64 bits");
  check(entropy_estimate(pattern(0x17), 16, 1, 4, 0).invalid == false, "entropy: 16 bytes give m 128");
  check(entropy_estimate(pattern(0x17), 31, 2, 4, 0).invalid, "entropy: 31 bytes are short of m 256");
  check(entropy_estimate(pattern(0x55), 8, 0, 4, 0x2493).low, "entropy: below threshold is low");
  check(!entropy_estimate(pattern(0x55), 8, 0, 4, 0x2492).low, "entropy: equal to threshold is not low");

  expect_equal(entropy_table(0), 0, "table entry 0");
  expect_equal(entropy_table(768), 65536, "table entry 768");
  expect_equal(entropy_table(900), 65536, "table entry past 768");

  // accuracy against the formula, bound from the estimator's description
  std::mt19937 random(7);
  double worst = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    std::array<uint8_t, 32> payload;
    const int style = trial % 4;
    for (unsigned i = 0; i < 32; ++i) {
      const uint32_t bits = random();
      payload[i] = style == 0 ? uint8_t(bits) : style == 1 ? uint8_t(bits & bits >> 8 & bits >> 16)
                                          : style == 2 ? uint8_t((bits & 7) == 0 ? 0xFF : 0)
                                                       : uint8_t(i % 3 ? 0x5A : bits);
    }
    const unsigned m = random() % 3;
    const unsigned n = 4 + random() % 5;
    const EntropyResult r = entropy_estimate(payload, 32, m, n, 0);
    const double h = entropy_formula(payload, 32, m, n);
    worst = std::max(worst, std::fabs(r.value / 65536.0 - h));
  }
  std::printf("entropy worst error %.7f\n", worst);
  check(worst <= 0.0015576, "entropy within 0.0015576 of the formula");
}

// STATISTICS
void test_statistics() {
  section("statistics");

  uint32_t R;
  int Lr;
  reciprocal(2, R, Lr);
  expect_equal(R, 65532, "reciprocal of 2: mantissa");
  expect_equal(uint64_t(int64_t(Lr)), uint64_t(int64_t(-2)), "reciprocal of 2: exponent");
  reciprocal(3, R, Lr);
  expect_equal(R, 43680, "reciprocal of 3: mantissa");
  expect_equal(uint64_t(int64_t(Lr)), uint64_t(int64_t(-2)), "reciprocal of 3: exponent");

  // the Newton step never exceeds 1/m and stays within 2^-10.5
  bool bounded = true;
  for (uint32_t m = 2; m <= 65536; ++m) {
    reciprocal(m, R, Lr);
    const double r = std::ldexp(double(R), Lr - 15);
    const double relative = r * m - 1.0;
    if (relative > 0 || relative < -std::pow(2.0, -10.5) || R < 32768 || R >= 65536) bounded = false;
  }
  check(bounded, "reciprocal within (-2^-10.5, 0] for m 2 to 65536");

  // the dither generator from reset
  uint64_t dither = kDitherSeed;
  const uint64_t first_word = dither_take(dither);
  const uint64_t second_word = dither_take(dither);
  check(first_word == kDitherSeed && second_word == 0xDC1B77AE0BF34DADull,
        "dither: the seed, then one xorshift step");

  // flow of lengths 100, 200, 150 at IATs 10 and 20, worked by hand
  StatsStep s = stats_first(100);
  expect_equal(s.stats.len_mean, 13107200, "packet 1: length mean");
  s = stats_update(s.stats, s.real, 1, 200, 10, 10, first_word);
  expect_equal(s.stats.len_mean, 19660400, "packet 2: length mean");
  expect_equal(s.stats.len_var, (43u << 20) | 639992, "packet 2: length variance");
  expect_equal(s.stats.iat_mean, 1310720, "packet 2: IAT mean");
  expect_equal(s.stats.iat_var, 0, "packet 2: IAT variance");
  expect_equal(mean_code(s.stats.len_mean), 149, "packet 2: length mean code");
  expect_equal(var_code(s.stats.len_var), 44257, "packet 2: length variance code");
  s = stats_update(s.stats, s.real, 2, 150, 20, 10, second_word);
  expect_equal(s.stats.len_mean, 19660534, "packet 3: length mean");
  expect_equal(s.stats.len_var, (42u << 20) | 853432, "packet 3: length variance");
  expect_equal(s.stats.iat_mean, 1966040, "packet 3: IAT mean");
  expect_equal(s.stats.iat_var, (36u << 20) | 819182, "packet 3: IAT variance");
  check(!s.exp_phase && !s.range_fault, "packet 3: exact phase");
  check(std::fabs(s.real.len_var - 5000.0 / 3) < 1e-9 && std::fabs(s.real.iat_var - 25.0) < 1e-9,
        "packet 3: double model is the population variance");

  // the switch to the exponential update
  Stats prior;
  prior.len_mean = uint64_t(64) << 17;
  StatsStep before = stats_update(prior, StatsReal{}, 255, 64, 0, 8, kDitherSeed);
  StatsStep after = stats_update(prior, StatsReal{}, 256, 64, 0, 8, kDitherSeed);
  check(!before.exp_phase && after.exp_phase, "k 8: exponential from the 257th packet");
  check(stats_update(prior, StatsReal{}, 300, 64, 0, 3, kDitherSeed).exp_phase,
        "k below 8 clamps to 8");

  // variance code order and a constant flow
  check(var_code((20u << 20) | 0x80000) < var_code((20u << 20) | 0xFFFFF) &&
            var_code((20u << 20) | 0xFFFFF) < var_code((21u << 20) | 0x80000),
        "variance code follows the value");

  // accuracy and range over 4096-packet flows
  std::mt19937 random(11);
  double worst = 0;
  bool accurate = true;
  bool in_range = true;
  bool constant_zero = true;
  for (unsigned k : {8u, 10u, 11u, 12u}) {
    for (int pattern_index = 0; pattern_index < 6; ++pattern_index) {
      StatsStep state = stats_first(0);
      uint64_t flow_dither = kDitherSeed;
      for (unsigned count = 0; count < 4096; ++count) {
        uint16_t length = 0;
        uint16_t iat = 0;
        switch (pattern_index) {
          case 0: length = uint16_t(64 + random() % 35); iat = uint16_t(random() % 65536); break;
          case 1: length = uint16_t(count == 0 ? 1000 : (count % 2 ? 1000 : 1010)); iat = uint16_t(count % 3 ? 7 : 6); break;
          case 2: length = 64; iat = uint16_t(6 + random() % 2); break;
          case 3: length = 1500; iat = 1000; break;
          case 4: length = uint16_t(count % 2 ? 65535 : 0); iat = uint16_t(count % 2 ? 0 : 65535); break;
          default:
            length = uint16_t(random() % 1000 == 0 ? 65535 : 100 + random() % 4);
            iat = uint16_t(random() % 500 == 0 ? 60000 : 20 + random() % 3);
            break;
        }
        if (count == 0)
          state = stats_first(length);
        else
          state = stats_update(state.stats, state.real, uint16_t(count), length, iat, k,
                               dither_take(flow_dither));
        in_range &= !state.range_fault;
        const double pairs[4][2] = {{mean_value(state.stats.len_mean), state.real.len_mean},
                                    {var_value(state.stats.len_var), state.real.len_var},
                                    {mean_value(state.stats.iat_mean), state.real.iat_mean},
                                    {var_value(state.stats.iat_var), state.real.iat_var}};
        for (const auto &pair : pairs) {
          accurate &= within_accuracy(pair[0], pair[1]);
          if (std::fabs(pair[1]) > 1e-3) worst = std::max(worst, std::fabs(pair[0] - pair[1]) / std::fabs(pair[1]));
        }
      }
      if (pattern_index == 3) constant_zero &= state.stats.len_var == 0 && state.stats.iat_var == 0;
    }
  }
  std::printf("statistics worst relative error %.3g\n", worst);
  check(accurate, "statistics within 0.5% of the double recurrence");
  check(in_range, "statistics intermediates stay in range");
  check(constant_zero, "constant features give variance zero");
}

// TREE
std::array<Node, kNodes> tree_program(std::array<bool, kNodes> &written) {
  std::array<Node, kNodes> bank{};
  auto test = [&](unsigned index, unsigned fsel, unsigned thr) {
    bank[index] = Node{false, uint8_t(fsel), uint16_t(thr)};
    written[index] = true;
  };
  auto leaf = [&](unsigned index, unsigned cls, unsigned action) {
    bank[index] = Node{true, 0, uint16_t(action << 4 | cls)};
    written[index] = true;
  };
  test(0, 0, 100);  // length >= 100 goes right
  leaf(1, 3, 1);
  test(2, 9, 443);  // dport
  leaf(5, 5, 2);
  test(6, 13, 0);  // feature 13 is zero, always right
  test(14, 15, 0);
  test(30, 14, 0);
  test(62, 13, 0);
  test(126, 13, 0);
  test(254, 2, 0x2B);  // level 7 is a leaf whatever its bit
  return bank;
}

void test_tree() {
  section("tree");
  std::array<bool, kNodes> written{};
  const auto bank = tree_program(written);
  std::array<uint16_t, kFeatures> f{};
  f[0] = 99;
  TreeResult r = tree_walk(bank, written, f);
  check(r.known && r.cls == 3 && r.action == 1 && r.path.size() == 2, "tree: short packet to node 1");
  f[0] = 100;
  f[9] = 442;
  r = tree_walk(bank, written, f);
  check(r.cls == 5 && r.action == 2 && r.path.back() == 5, "tree: dport 442 to node 5");
  f[9] = 443;
  f[13] = 7;  // the walk reads feature 13 as given; the model passes zero
  r = tree_walk(bank, written, f);
  check(r.cls == 0xB && r.action == 2 && r.path.size() == 8 && r.path.back() == 254,
        "tree: test node at level 7 ends the walk as a leaf");
  std::array<bool, kNodes> partial = written;
  partial[5] = false;
  f[9] = 0;
  check(!tree_walk(bank, partial, f).known, "tree: unwritten node makes the result unknown");

  Node n = Node::from_word(0x8007FFFF);
  check(n.leaf && n.fsel == 7 && n.thr == 0xFFFF && n.word() == 0x8007FFFF, "node word round trip");
  expect_equal(Node::from_word(0x7FF0FFFF).word(), 0x0000FFFF, "node reserved bits read zero");
}

// RECORDS
void test_records() {
  section("records");
  Verdict v;
  v.flow = 0x1ABC;
  v.cls = 0xA;
  v.action = 3;
  v.entropy = 0x5C;
  v.seq = 0xBEEF;
  v.victim = true;
  v.not_keyed = true;
  v.bank = 1;
  v.no_program = true;
  const uint64_t word = v.pack();
  expect_equal(word, (uint64_t(0x1ABC)) | (uint64_t(0xA) << 13) | (uint64_t(3) << 17) | (uint64_t(0x5C) << 19) |
                  (uint64_t(0xBEEF) << 27) | (uint64_t(1) << 44) | (uint64_t(1) << 49) |
                  (uint64_t(1) << 51) | (uint64_t(1) << 52),
        "verdict layout");
  expect_equal(Verdict::unpack(word).pack(), word, "verdict round trip");
  expect_equal(v.flag_feature(), 0x142, "flag feature");

  ExportRecord e;
  e.reason = ExportReason::aged;
  e.flow = 0x1FFF;
  e.tag = 0xABCDEF;
  e.count = 0x1234;
  e.last = 0x89ABCDEF;
  e.stats.iat_var = 0x3FFFFFF;
  e.stats.iat_mean = 0x1FFFFFFFF;
  e.stats.len_var = 0x2AAAAAA;
  e.stats.len_mean = 0x155555555;
  e.op_time = 0xFEDCBA98;
  e.next_seq = 0x7777;
  const Wide w = e.pack();
  expect_equal(w[0] & 3, 2, "export reason bits 1:0");
  expect_equal((w[0] >> 2) & 0x1FFF, 0x1FFF, "export flow bits 14:2");
  expect_equal((w[0] >> 15) & 0xFFFFFF, 0xABCDEF, "export tag bits 38:15");
  expect_equal((w[0] >> 39) & 0xFFFF, 0x1234, "export count bits 54:39");
  expect_equal(((w[0] >> 55) | (w[1] << 9)) & 0xFFFFFFFF, 0x89ABCDEF, "export last bits 86:55");
  expect_equal((w[1] >> (87 - 64)) & 0x3FFFFFF, 0x3FFFFFF, "export IAT var bits 112:87");
  expect_equal(((w[3] >> (205 - 192)) & 0xFFFFFFFF), 0xFEDCBA98, "export op time bits 236:205");
  expect_equal((w[3] >> (237 - 192)) & 0xFFFF, 0x7777, "export next seq bits 252:237");
  expect_equal(w[3] >> 61, 0, "export reserved bits");
  check(ExportRecord::unpack(w) == e, "export round trip");
}

// REGISTERS
void test_registers() {
  section("registers");
  Model model;
  uint64_t cycle = 10;
  model.reset(cycle);
  auto read = [&](uint16_t addr) { return model.apb_read(addr, ++cycle); };
  auto write = [&](uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    return model.apb_write(addr, data, strb, ++cycle);
  };

  expect_equal(read(kRegId).data, kIdValue, "ID");
  expect_equal(read(kRegCtrl).data, kCtrlReset, "CTRL reset");
  expect_equal(read(kRegAgeTimeout).data, 0xFFFFFFFF, "AGE_TIMEOUT reset");
  expect_equal(read(kRegCmd).data, 0, "CMD reads 0");
  const ApbResult status = read(kRegStatus);
  check(!status.slverr && (status.data_mask & 1) && !(status.data & 1), "INIT_DONE low early in the sweep");
  check((status.data & 0x3E) == 0 && (status.data_mask & 0x3E) == 0x3E, "STATUS reset bits");

  // address map
  for (uint16_t addr : {0x028, 0x0FC, 0x198, 0x19C, 0x3FC, 0x7FC, 0x800, 0xFFC, 0x001, 0x402, 0x104 + 1})
    check(read(addr).slverr, "read of unmapped 0x" + std::to_string(addr) + " gets PSLVERR");
  check(!read(0x7F8).slverr, "node 254 is mapped");
  check(!read(kRegExports).slverr, "EXPORTS is mapped");
  check(!read(kRegExports + kCounterHigh).slverr, "EXPORTS high word is mapped");
  check(!read(0x7F8).data_mask, "node never written reads undefined");

  // writes that get PSLVERR
  check(write(kRegId, 0).slverr, "write to ID");
  check(write(kRegStatus, 0).slverr, "write to STATUS");
  check(write(kRegRxPkts, 0, 0x7).slverr, "counter write without all strobes");
  check(write(0x028, 0).slverr, "write to unmapped");
  check(write(kRegEntThr, 0x1234, 0x7).slverr, "write without all strobes");
  check(write(kRegCtrl, 0x0A8C).slverr, "CTRL ENT_M 3");
  check(write(kRegCtrl, 0x0A30).slverr, "CTRL ENT_N 3");
  check(write(kRegCtrl, 0x0A90).slverr, "CTRL ENT_N 9");
  check(write(kRegCtrl, 0x0780).slverr, "CTRL WEXP 7");
  check(write(kRegCtrl, 0x0D80).slverr, "CTRL WEXP 13");
  expect_equal(read(kRegCtrl).data, kCtrlReset, "CTRL unchanged after refused writes");
  expect_equal(read(kRegEntThr).data, 0, "ENT_THR unchanged after a partial-strobe write");
  check(write(kRegTscale, 21).slverr, "TSCALE 21");

  // accepted writes
  check(!write(kRegCtrl, 0xFFFFF84B).slverr, "CTRL with reserved bits");
  expect_equal(read(kRegCtrl).data, 0x84B, "CTRL reserved bits read zero");
  check(!write(kRegEntThr, 0xFFFF1234).slverr, "ENT_THR write");
  expect_equal(read(kRegEntThr).data, 0x1234, "ENT_THR keeps bits 15:0");
  check(!write(kRegTscale, 3).slverr, "TSCALE change while empty and idle");
  expect_equal(read(kRegTscale).data, 3, "TSCALE value");
  check(!write(kRegCmd, 0).slverr, "CMD 0 does nothing");

  // counter words: a low-word read latches the high word, a low-word write
  // stores the latch above the written word
  check(!write(kRegHits + kCounterHigh, 0x00000007).slverr, "HITS high word write");
  check(!write(kRegHits, 0xFFFFFFFE).slverr, "HITS low word write");
  expect_equal(read(kRegHits + kCounterHigh).data, 7, "high word written reads from the latch");
  expect_equal(read(kRegHits).data, 0xFFFFFFFE, "HITS low word after the preset");
  expect_equal(read(kRegHits + kCounterHigh).data, 7, "HITS high word after the preset");
  expect_equal(read(kRegRxPkts).data, 0, "RX_PKTS low word");
  expect_equal(read(kRegHits + kCounterHigh).data, 0, "the latch follows the last low-word read");
  check(!write(kRegHits + kCounterHigh, 0).slverr && !write(kRegHits, 0).slverr, "HITS cleared");
  expect_equal(read(kRegHits).data, 0, "HITS low word cleared");
  check(!write(kRegCtrl, kCtrlReset).slverr, "CTRL back to reset");
  check(!write(kRegTscale, 0).slverr, "TSCALE back to 0");

  // node window and commit
  check(!write(kRegNode, 0x80000013).slverr, "node 0 write");
  expect_equal(read(kRegNode).data, 0x80000013, "node 0 read back");
  check(!write(kRegCmd, 2).slverr, "commit");
  const ApbResult after = read(kRegStatus);
  expect_equal(after.data & 0x1C, 0x14, "ACTIVE_BANK 1, bank 1 valid");
  check(!read(kRegNode).data_mask, "new shadow bank 0 was never written");

  // a packet keeps its bank busy
  cycle += 3000;
  const Bytes frame = frame_udp(2, 7, 9);
  model.packet(frame, -1, 0, 5000, ++cycle);
  check(!model.apb_write(kRegCmd, 2, 0xF, cycle).slverr, "commit in the cycle of a first beat");
  const ApbResult busy_node = write(kRegNode + 8, 0x80000001);
  check(busy_node.slverr_known && busy_node.slverr, "node write while the shadow bank is busy");
  const ApbResult busy_commit = write(kRegCmd, 2);
  check(!busy_commit.slverr_known || busy_commit.slverr, "commit while the shadow bank may be busy");
  if (!busy_commit.slverr_known) model.apb_resolve(true);
  const ApbResult busy_status = read(kRegStatus);
  check((busy_status.data_mask & 0x20) == 0 || (busy_status.data & 0x20), "SHADOW_BUSY not known low");
  const ApbResult tscale_busy = write(kRegTscale, 4);
  check(!tscale_busy.slverr_known || tscale_busy.slverr, "TSCALE change with a packet in flight");
  if (!tscale_busy.slverr_known) model.apb_resolve(true);

  // verdict out, the bank drains
  model.last_beat(cycle);
  const ExpectedVerdict verdict = model.next_verdict();
  check(verdict.fields.new_flow && verdict.fields.bank == 1 && !verdict.fields.no_program &&
            verdict.fields.cls == 3 && verdict.fields.action == 1,
        "packet uses the old bank 1, a single leaf");
  model.drain(cycle += 20);
  cycle += 10;
  const ApbResult idle_status = read(kRegStatus);
  expect_equal(idle_status.data & 0x7F & idle_status.data_mask, 0x19 & idle_status.data_mask,
        "STATUS after the drain: init done, bank 0 active, both valid");
  check((idle_status.data_mask & 0x60) == 0x60 && (idle_status.data & 0x60) == 0,
        "STATUS after the drain: shadow idle, block not idle (a flow is valid)");
  check(write(kRegTscale, 4).slverr, "TSCALE change with a valid flow");
  check(!write(kRegTscale, 0).slverr, "TSCALE rewrite of the current value");
  expect_equal(read(kRegOccupancy).data, 1, "OCCUPANCY");
  expect_equal(read(kRegNewFlows).data, 1, "NEW_FLOWS");
  expect_equal(read(kRegRxPkts).data, 1, "RX_PKTS");
  expect_equal(read(kRegRxPort0).data, 1, "RX_PORT0");
  check(!write(kRegNode + 8, 0x80000001).slverr, "node write once the bank is idle");

  // flush
  check(!write(kRegCmd, 1).slverr, "flush");
  const ApbResult flushing = read(kRegStatus);
  check((flushing.data_mask & 2) && (flushing.data & 2), "FLUSH_BUSY high");
  check(write(kRegCmd, 1).slverr, "second flush while flushing");
  check(write(kRegCmd, 3).slverr, "flush and commit while flushing: refused together");
  expect_equal(read(kRegStatus).data & 4, 0, "commit refused with the flush");
}

// TSCALE WRITES AND FIRST BEATS
void test_tscale_first_beat() {
  section("TSCALE writes and first beats");
  Model model;
  uint64_t cycle = 10;
  model.reset(cycle);
  cycle += 3000;
  Bytes arp = ethernet(0x0806);
  arp.resize(60, 0);
  check(!Model::parse_only(arp).keyed, "ARP frame is not keyed");

  // IDLE does not see a first beat in its own cycle, a TSCALE write sees it one cycle later
  model.packet(arp, -1, 0, 5000, ++cycle);
  const ApbResult status = model.apb_read(kRegStatus, cycle);
  check((status.data_mask & 0x40) && (status.data & 0x40), "IDLE high in the cycle of a first beat");
  const ApbResult after = model.apb_write(kRegTscale, 3, 0xF, ++cycle);
  check(after.slverr_known && after.slverr, "TSCALE change one cycle after a first beat");
  model.last_beat(cycle);
  const ExpectedVerdict verdict = model.next_verdict();
  check(verdict.fields.not_keyed, "ARP verdict");
  model.drain(cycle += 20);
  cycle += 10;
  check(!model.apb_write(kRegTscale, 3, 0xF, ++cycle).slverr, "TSCALE change once the packet left");
  check(model.errors().empty(), "no model error so far");

  // A first beat in the access phase of a TSCALE write is a design error
  model.packet(arp, -1, 0, 6000, ++cycle);
  model.apb_write(kRegTscale, 3, 0xF, cycle);
  check(model.errors().size() == 1, "first beat in a TSCALE access phase reported");
  model.packet(arp, -1, 0, 6100, ++cycle);
  model.apb_write(kRegTscale, 3, 0x3, cycle);
  check(model.errors().size() == 2, "also for a write refused for its strobes");
}

// OPERATION ORDER AND CHECKER
struct Traffic {
  Bytes frame;
  uint64_t time_ns;
};

void test_operation_order() {
  section("operation order");
  Model reference;
  Model checker;
  uint64_t cycle = 100;
  reference.reset(cycle);
  checker.reset(cycle);
  cycle = 5000;

  // flows 0..5 of one set would need a constructed collision, so use distinct
  // flows and then fill one set by searching ports for set 0x100
  std::vector<Bytes> same_set;
  for (unsigned port = 1; same_set.size() < 6 && port < 200000; ++port) {
    const Bytes f = frame_udp(40, port & 0xFFFF, 9000 + (port >> 16));
    if (Model::parse_only(f).set == 0x100) same_set.push_back(f);
  }
  check(same_set.size() == 6, "six flows of set 0x100 found");

  // ways fill in order, then the idlest entry is evicted
  std::vector<ExpectedVerdict> verdicts;
  uint64_t time = 1000;
  for (int i = 0; i < 4; ++i) {
    reference.packet(same_set[i], -1, 0, time += 100, ++cycle);
    reference.last_beat(cycle);
    verdicts.push_back(reference.next_verdict());
    expect_equal(verdicts.back().fields.flow, 0x100 * 4 + i, "new flow takes the lowest invalid way");
  }
  reference.packet(same_set[0], -1, 0, time += 100, ++cycle);  // flow 0 becomes recent
  reference.last_beat(cycle);
  verdicts.push_back(reference.next_verdict());
  check(!verdicts.back().fields.new_flow && verdicts.back().fields.flow == 0x400, "hit on way 0");
  expect_equal(verdicts.back().features[1], 400, "IAT of the hit");
  expect_equal(verdicts.back().features[2], 2, "count feature after the hit");
  reference.packet(same_set[4], -1, 0, time += 100, ++cycle);
  reference.last_beat(cycle);
  verdicts.push_back(reference.next_verdict());
  check(verdicts.back().fields.new_flow && verdicts.back().fields.victim &&
            verdicts.back().fields.flow == 0x401,
        "miss evicts way 1, the largest idle time");
  check(verdicts.back().eviction && verdicts.back().eviction->count == 1 &&
            verdicts.back().eviction->next_seq == 6 && verdicts.back().eviction->op_time == time,
        "eviction export fields");

  // the checker sees the same stream through the observed interface
  time = 1000;
  uint64_t observe_cycle = 5000;
  const int order[] = {0, 1, 2, 3, 0, 4};
  for (int i = 0; i < 6; ++i) {
    checker.packet(same_set[order[i]], -1, 0, time += 100, ++observe_cycle);
    checker.last_beat(observe_cycle);
  }
  for (int i = 0; i < 6; ++i) checker.observe_verdict(verdicts[i].data, ++observe_cycle);
  checker.observe_export(verdicts[5].eviction->pack(), ++observe_cycle, time);
  check(checker.errors().empty(), "checker accepts the reference stream");
  check(checker.verdicts_checked() == 6 && checker.exports_checked() == 1, "checker compared all records");

  // an aged export placed before packet 6, then packet 6 of the aged flow is new again
  checker.apb_write(kRegAgeTimeout, 50, 0xF, ++observe_cycle);
  checker.apb_write(kRegAgeInterval, 10, 0xF, ++observe_cycle);
  reference.apb_write(kRegAgeTimeout, 50, 0xF, observe_cycle);
  const Entry &way2 = reference.entry(0x402);
  ExportRecord aged;
  aged.reason = ExportReason::aged;
  aged.flow = 0x402;
  aged.tag = way2.tag;
  aged.count = way2.count;
  aged.last = way2.last;
  aged.stats = way2.stats;
  aged.op_time = uint32_t(time + 500);
  aged.next_seq = 6;
  check(reference.apply_scanner_export(aged).empty(), "aged export consistent with the reference");
  reference.packet(same_set[2], -1, 0, time + 600, ++cycle);
  reference.last_beat(cycle);
  const ExpectedVerdict again = reference.next_verdict();
  check(again.fields.new_flow && !again.fields.victim && again.fields.flow == 0x402,
        "packet after aging starts a new flow in the freed way");

  checker.packet(same_set[2], -1, 0, time + 600, ++observe_cycle);
  checker.last_beat(observe_cycle);
  checker.observe_verdict(again.data, ++observe_cycle);  // verdict before the export
  check(checker.verdicts_checked() == 6, "verdict waits while the scanner may place an op before it");
  checker.observe_export(aged.pack(), ++observe_cycle, time + 700);
  check(checker.errors().empty(), "aged export placed by next_seq");
  check(checker.verdicts_checked() == 6, "verdict still waits, another scanner op may precede it");
  checker.drain(++observe_cycle);
  check(checker.errors().empty(), "verdict after the aged flow matches at the drain");
  check(checker.verdicts_checked() == 7, "waiting verdict compared at the drain");

  // faults the checker must report
  Model faulty;
  faulty.reset(0);
  faulty.packet(same_set[0], -1, 0, 100, 3000);
  faulty.last_beat(3000);
  ExpectedVerdict wrong = verdicts[0];
  faulty.observe_verdict(wrong.data ^ (uint64_t(1) << 13), 3001);
  check(faulty.errors().size() == 1, "checker reports a wrong class");
  ExportRecord early = aged;
  early.op_time = aged.last + 10;
  early.flow = 0x400;
  faulty.apb_write(kRegAgeTimeout, 50, 0xF, 3002);
  faulty.apb_write(kRegAgeInterval, 1, 0xF, 3003);
  early.tag = faulty.entry(0x400).tag;
  early.count = 1;
  early.last = faulty.entry(0x400).last;
  early.stats = faulty.entry(0x400).stats;
  early.op_time = early.last + 20;
  early.next_seq = 1;
  faulty.observe_export(early.pack(), 3004, 200);
  check(faulty.errors().size() == 2, "checker reports an aged export before its timeout");
  faulty.drain(4000);
  check(faulty.errors().size() == 2, "drain finds nothing else");
}

// A SHORT FLOW THROUGH THE MODEL
void test_flow() {
  section("flow");
  Model model;
  model.reset(0);
  uint64_t cycle = 3000;
  Bytes frames[3] = {frame_udp(100 - 28, 5, 6), frame_udp(200 - 28, 5, 6), frame_udp(150 - 28, 5, 6)};
  const uint64_t times[3] = {1000, 1010, 1030};
  for (int i = 0; i < 3; ++i) {
    model.packet(frames[i], -1, 0, times[i], ++cycle);
    model.last_beat(cycle);
  }
  const ExpectedVerdict v1 = model.next_verdict();
  const ExpectedVerdict v2 = model.next_verdict();
  const ExpectedVerdict v3 = model.next_verdict();
  check(v1.fields.new_flow && !v2.fields.new_flow && !v3.fields.new_flow, "one flow");
  expect_equal(v2.features[1], 10, "packet 2 IAT");
  expect_equal(v3.features[1], 20, "packet 3 IAT");
  expect_equal(v2.features[4], 44257, "packet 2 length variance code");
  const Entry &e = model.entry(v3.fields.flow);
  expect_equal(e.count, 3, "flow count");
  expect_equal(e.last, 1030, "flow last arrival");
  expect_equal(e.stats.len_mean, 19660534, "flow length mean");
  expect_equal(e.stats.len_var, (42u << 20) | 853432, "flow length variance");
  expect_equal(e.stats.iat_mean, 1966040, "flow IAT mean");
  expect_equal(e.stats.iat_var, (36u << 20) | 819182, "flow IAT variance");
  expect_equal(v3.features[3], 149, "length mean code, 149.998 floored");
  expect_equal(v3.features[5], 14, "IAT mean code");
  std::array<uint8_t, 32> window{};
  for (unsigned i = 0; i < 32; ++i) window[i] = uint8_t(0x30 + i);
  expect_equal(v3.fields.entropy, entropy_estimate(window, 32, 0, 8, 0).value >> 8,
        "verdict entropy is bits 15:8 of the estimate of the payload window");
  check(!v3.fields.entropy_invalid, "entropy valid for a 122-byte payload");
  check(model.errors().empty(), "flow raised no model error");

  // keep faults change the class
  Model faults;
  faults.reset(0);
  Bytes long_frame = frame_udp(200, 5, 6);
  faults.packet(long_frame, 1, 0, 100, 3000);  // window ends in beat 2
  faults.packet(long_frame, 6, 0, 200, 3001);
  faults.last_beat(3001);
  faults.last_beat(3002);
  const ExpectedVerdict early = faults.next_verdict();
  const ExpectedVerdict late = faults.next_verdict();
  check(early.fields.parse_error && early.fields.not_keyed && early.fields.flow == 0,
        "keep fault before the record: parse error");
  check((early.mask & (uint64_t(0xF) << 13)) == 0, "keep fault: class not checked");
  check(!late.fields.parse_error && late.fields.new_flow, "keep fault after the record: processed");
  faults.drain(4000);
  const ApbResult late_keep = faults.apb_read(kRegLateKeep, 4100);
  expect_equal(late_keep.data, 1, "LATE_KEEP");
  expect_equal(faults.apb_read(kRegParseErr, 4101).data, 1, "PARSE_ERR");
  expect_equal(faults.apb_read(kRegNotKeyed, 4102).data, 1, "NOT_KEYED");
  check(faults.apb_read(kRegLenSat, 4103).data_mask == 0, "LEN_SAT open after an early keep fault");
}

// FLUSH WALK
void test_flush() {
  section("flush walk");
  auto run = [](const std::vector<unsigned> &skip_flows, bool insert_ahead, bool export_ahead) {
    Model model;
    model.reset(0);
    uint64_t cycle = 3000;
    std::vector<uint16_t> flows;
    for (unsigned port = 1; port <= 3; ++port) {
      model.packet(frame_udp(30, port * 1000, 53), -1, 0, 100 * port, ++cycle);
      model.last_beat(cycle);
      flows.push_back(model.next_verdict().fields.flow);
    }
    std::sort(flows.begin(), flows.end());
    model.apb_write(kRegCmd, 1, 0xF, ++cycle);

    auto flush = [&](uint16_t flow, uint16_t next_seq) {
      ExportRecord r;
      r.reason = ExportReason::flushed;
      const Entry &e = model.entry(flow);
      r.flow = flow;
      r.tag = e.tag;
      r.count = e.count;
      r.last = e.last;
      r.stats = e.stats;
      r.op_time = 400;
      r.next_seq = next_seq;
      return model.apply_scanner_export(r, ++cycle);
    };
    // a flow inserted ahead of the walk before a later export must be flushed
    uint16_t next_seq = 3;
    uint16_t extra_flow = 0;
    for (unsigned i = 0; i < flows.size(); ++i) {
      if (std::find(skip_flows.begin(), skip_flows.end(), i) == skip_flows.end()) flush(flows[i], next_seq);
      if (i == 0 && insert_ahead) {
        Bytes extra;
        for (unsigned port = 1; port < 60000; ++port) {
          extra = frame_udp(30, port, 77);
          if (Model::parse_only(extra).set * kWays > flows.back()) break;
        }
        model.packet(extra, -1, 0, 500, ++cycle);
        model.last_beat(cycle);
        extra_flow = model.next_verdict().fields.flow;
        next_seq = 4;
      }
    }
    if (export_ahead) flush(extra_flow, next_seq);
    model.observe_status(0x19, cycle += 20000);
    model.drain(++cycle);
    return model.errors();
  };
  check(run({}, false, false).empty(), "flush exporting every valid pair passes");
  const auto skipped = run({1}, false, false);
  check(!skipped.empty() && skipped[0].find("skipped valid pair") != std::string::npos,
        "flush skipping a valid pair is reported");
  const auto tail = run({2}, false, false);
  check(!tail.empty() && tail[0].find("ended without pair") != std::string::npos,
        "flush ending before the last valid pair is reported");
  const auto ahead = run({}, true, false);
  check(!ahead.empty(), "flow inserted ahead of the walk and not flushed is reported");
  check(run({}, true, true).empty(), "flow inserted ahead of the walk and flushed passes");
}

// KEEP FAULT BETWEEN THE READINGS OF RECORD FORMATION
void test_keep_unsure() {
  section("keep fault settled by the verdict");
  Bytes arp = ethernet(0x0806);
  fill(arp, 76, 0);
  const Parsed p = parse_frame(arp, 1, 0, false, false);
  check(p.keep_fault_unsure, "keep fault in beat 1 of a non-IP frame is open");
  for (int parse_error = 0; parse_error < 2; ++parse_error) {
    Model model;
    model.reset(0);
    model.packet(arp, 1, 0, 100, 3000);
    model.last_beat(3002);
    Verdict v;
    v.entropy = 0xFF;
    v.entropy_invalid = true;
    v.not_keyed = true;
    v.parse_error = parse_error;
    v.no_program = true;
    model.observe_verdict(v.pack(), 3010);
    model.drain(3020);
    check(model.errors().empty(), std::string("verdict with parse error ") + char('0' + parse_error) + " accepted");
    expect_equal(model.apb_read(kRegLateKeep, 3100).data, parse_error ? 0 : 1, "LATE_KEEP follows the verdict");
    expect_equal(model.apb_read(kRegParseErr, 3101).data, parse_error, "PARSE_ERR follows the verdict");
  }
}

// CHECKER AGAINST A REFERENCE STREAM WITH RANDOM AGING AND DELAYS
struct Event {
  uint64_t cycle;
  int kind;  // 0 first beat, 1 verdict, 2 export
  size_t index;
};

std::vector<std::string> replay(uint32_t seed, int fault) {
  std::mt19937 random(seed);
  std::vector<Bytes> flows;
  for (unsigned port = 1; flows.size() < 24 && port < 400000; ++port) {
    const Bytes f = frame_udp(20 + port % 40, port & 0xFFFF, 1000 + (port >> 16));
    const unsigned set = Model::parse_only(f).set;
    if (set == 0x10 || set == 0x11 || set == 0x12) flows.push_back(f);
  }

  Model reference;
  reference.reset(0);
  reference.apb_write(kRegAgeTimeout, 300, 0xF, 1);
  std::vector<Bytes> frames;
  std::vector<uint64_t> times;
  std::vector<uint64_t> verdicts;
  std::vector<std::pair<Wide, uint64_t>> exports;  // record and the packets accepted before it
  uint64_t time = 10000;
  const unsigned packets = 600;
  for (unsigned id = 0; id < packets; ++id) {
    // aging ops on random pairs of the three sets, placed before this packet
    const unsigned tries = random() % 3;
    for (unsigned t = 0; t < tries && id > 0; ++t) {
      const uint16_t flow = uint16_t((0x10 + random() % 3) * kWays + random() % kWays);
      const Entry &e = reference.entry(flow);
      const uint32_t now = uint32_t(time + random() % 20);
      if (!e.valid || uint32_t(now - e.last) <= 300) continue;
      ExportRecord r;
      r.reason = ExportReason::aged;
      r.flow = flow;
      r.tag = e.tag;
      r.count = e.count;
      r.last = e.last;
      r.stats = e.stats;
      r.op_time = now;
      r.next_seq = uint16_t(id);
      const std::string problem = reference.apply_scanner_export(r);
      if (!problem.empty()) return {"reference: " + problem};
      exports.push_back({r.pack(), id});
    }
    time += 20 + random() % (random() % 8 == 0 ? 2000 : 200);
    frames.push_back(flows[random() % flows.size()]);
    times.push_back(time);
    reference.packet(frames.back(), -1, 0, time, 100 + id);
    reference.last_beat(100 + id);
    const ExpectedVerdict v = reference.next_verdict();
    verdicts.push_back(v.data);
    if (v.eviction) exports.push_back({v.eviction->pack(), id + 1});
  }

  // cycles: packets every 10, verdicts and exports with independent delays
  std::vector<Event> events;
  std::vector<uint64_t> accept(packets);
  for (unsigned id = 0; id < packets; ++id) {
    accept[id] = 10000 + 10 * id;
    events.push_back({accept[id], 0, id});
  }
  uint64_t last = 0;
  for (unsigned id = 0; id < packets; ++id) {
    last = std::max(last + 1, accept[id] + 5 + random() % 60);
    events.push_back({last, 1, id});
  }
  last = 0;
  for (size_t i = 0; i < exports.size(); ++i) {
    const uint64_t placed = exports[i].second ? accept[exports[i].second - 1] : 0;
    last = std::max(last + 1, placed + 3 + random() % 150);
    events.push_back({last, 2, i});
  }
  std::stable_sort(events.begin(), events.end(),
                   [](const Event &a, const Event &b) { return a.cycle < b.cycle || (a.cycle == b.cycle && a.kind < b.kind); });

  if (fault == 1) exports[exports.size() / 2].first[2] ^= uint64_t(1) << 20;  // a length variance bit
  if (fault == 2) verdicts[packets / 2] ^= uint64_t(1) << 44;                 // victim flag
  if (fault == 3) std::swap(exports[3], exports[4]);                           // order

  Model checker;
  checker.reset(0);
  checker.apb_write(kRegAgeTimeout, 300, 0xF, 1);
  checker.apb_write(kRegAgeInterval, 16, 0xF, 2);
  for (const Event &e : events) {
    if (e.kind == 0) {
      checker.packet(frames[e.index], -1, 0, times[e.index], e.cycle);
      checker.last_beat(e.cycle);
    } else if (e.kind == 1) {
      checker.observe_verdict(verdicts[e.index], e.cycle);
    } else {
      checker.observe_export(exports[e.index].first, e.cycle, times.back() + 100000);
    }
  }
  checker.drain(events.back().cycle + 100);
  std::vector<std::string> result = checker.errors();
  if (fault == 0 && checker.verdicts_checked() != packets) result.push_back("not every verdict compared");
  if (fault == 0 && checker.exports_checked() != exports.size()) result.push_back("not every export compared");
  if (fault == 0 && exports.size() < 50) result.push_back("too few exports to exercise the order");
  return result;
}

void test_replay() {
  section("checker replay");
  for (uint32_t seed = 1; seed <= 6; ++seed) {
    const auto errors = replay(seed, 0);
    check(errors.empty(), "replay seed " + std::to_string(seed) + " clean" +
                              (errors.empty() ? "" : ": " + errors.front()));
  }
  check(!replay(3, 1).empty(), "replay reports a corrupted export");
  check(!replay(3, 2).empty(), "replay reports a corrupted verdict");
  check(!replay(3, 3).empty(), "replay reports exports out of order");
}

}  // namespace

int main() {
  test_crc();
  test_parser();
  test_entropy();
  test_statistics();
  test_tree();
  test_records();
  test_registers();
  test_tscale_first_beat();
  test_operation_order();
  test_flow();
  test_flush();
  test_keep_unsure();
  test_replay();
  std::printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
