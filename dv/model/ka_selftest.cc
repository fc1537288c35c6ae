#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "ka_build.h"
#include "ka_frames.h"
#include "ka_model.h"
#include "ka_rulegen.h"
#include "kt_acl_regs.h"

using namespace ka;

namespace {

int failures = 0;
int checks = 0;

void expect_equal(uint64_t got, uint64_t want, const std::string &what) {
  ++checks;
  if (got != want) {
    ++failures;
    std::printf("FAIL %s: got %llu (0x%llx), want %llu (0x%llx)\n", what.c_str(), (unsigned long long)got,
                (unsigned long long)got, (unsigned long long)want, (unsigned long long)want);
  }
}

void expect_true(bool condition, const std::string &what) { expect_equal(condition, 1, what); }

void section(const char *name) { std::printf("-- %s\n", name); }

Address v4(unsigned a, unsigned b, unsigned c, unsigned d) { return Address::ipv4(a << 24 | b << 16 | c << 8 | d); }

// Frame bytes from hex text, spaces ignored
std::vector<uint8_t> hex(const std::string &text) {
  std::vector<uint8_t> bytes;
  std::string digits;
  for (char c : text)
    if (c != ' ') digits += c;
  for (size_t i = 0; i + 1 < digits.size(); i += 2) bytes.push_back(uint8_t(std::stoul(digits.substr(i, 2), nullptr, 16)));
  return bytes;
}

std::vector<uint8_t> padded(std::vector<uint8_t> bytes) {
  if (bytes.size() < 60) bytes.resize(60, 0);
  return bytes;
}

void expect_chunks(const Key &key, const std::array<uint16_t, kChunks> &want, const std::string &what) {
  const auto got = key.chunks();
  for (unsigned i = 0; i < kChunks; ++i) expect_equal(got[i], want[i], what + " chunk " + std::to_string(i));
}

// ADDRESSES
void test_addresses() {
  section("prefix masks and address arithmetic");
  expect_equal(prefix_mask(0).high, 0, "/0 high");
  expect_equal(prefix_mask(0).low, 0, "/0 low");
  expect_equal(prefix_mask(1).high, 0x8000000000000000ull, "/1 high");
  expect_equal(prefix_mask(63).high, 0xFFFFFFFFFFFFFFFEull, "/63 high");
  expect_equal(prefix_mask(64).high, ~0ull, "/64 high");
  expect_equal(prefix_mask(64).low, 0, "/64 low");
  expect_equal(prefix_mask(65).low, 0x8000000000000000ull, "/65 low");
  expect_equal(prefix_mask(104).low, 0xFFFFFFFFFF000000ull, "/104 low (IPv4 /8)");
  expect_equal(prefix_mask(127).low, 0xFFFFFFFFFFFFFFFEull, "/127 low");
  expect_equal(prefix_mask(128).low, ~0ull, "/128 low");

  const Address zero;
  expect_equal(zero.minus(1).high, ~0ull, "0 - 1 wraps, high");
  expect_equal(zero.minus(1).low, ~0ull, "0 - 1 wraps, low");
  const Address edge{1, ~0ull};
  expect_equal(edge.plus(1).high, 2, "carry into high");
  expect_equal(edge.plus(1).low, 0, "carry, low");
  expect_equal(Address{2, 0}.minus(1).high, 1, "borrow from high");

  const Address ipv6{0x20010DB800000000ull, 0x0000000000000001ull};
  expect_equal(ipv6.chunk(0), 0x2001, "chunk 0 is bits 127:112");
  expect_equal(ipv6.chunk(1), 0x0DB8, "chunk 1");
  expect_equal(ipv6.chunk(7), 0x0001, "chunk 7 is bits 15:0");
}

// PREFIXES, at both ends of each prefix and one outside
void test_prefixes() {
  section("prefix edges");
  // IPv4 10.0.0.0/8 is 96 + 8 in the 128-bit space
  const Address ten = v4(10, 0, 0, 0);
  expect_true(!prefix_match(ten, 104, v4(9, 255, 255, 255)), "10/8: 9.255.255.255 outside");
  expect_true(prefix_match(ten, 104, v4(10, 0, 0, 0)), "10/8: 10.0.0.0 inside");
  expect_true(prefix_match(ten, 104, v4(10, 255, 255, 255)), "10/8: 10.255.255.255 inside");
  expect_true(!prefix_match(ten, 104, v4(11, 0, 0, 0)), "10/8: 11.0.0.0 outside");
  // An IPv4 prefix needs the 96 bits above the address to be zero
  expect_true(!prefix_match(ten, 104, Address{0, 0x0000FFFF0A000001ull}), "10/8: ::ffff:10.0.0.1 outside");
  expect_true(prefix_match(ten, 104, Address{0, 0x0A000001ull}), "10/8: ::10.0.0.1 inside");

  // /32 host and /31 pair
  const Address host = v4(192, 168, 1, 7);
  expect_true(!prefix_match(host, 128, v4(192, 168, 1, 6)), "/32: one below outside");
  expect_true(prefix_match(host, 128, host), "/32: the host");
  expect_true(!prefix_match(host, 128, v4(192, 168, 1, 8)), "/32: one above outside");
  expect_true(!prefix_match(v4(192, 168, 1, 6), 127, v4(192, 168, 1, 5)), "/31: below");
  expect_true(prefix_match(v4(192, 168, 1, 6), 127, v4(192, 168, 1, 6)), "/31: first");
  expect_true(prefix_match(v4(192, 168, 1, 6), 127, v4(192, 168, 1, 7)), "/31: last");
  expect_true(!prefix_match(v4(192, 168, 1, 6), 127, v4(192, 168, 1, 8)), "/31: above");

  // IPv4 /0 is length 96: every IPv4 address, no IPv6 address above
  expect_true(prefix_match(Address{}, 96, v4(255, 255, 255, 255)), "IPv4 /0: 255.255.255.255");
  expect_true(prefix_match(Address{}, 96, v4(0, 0, 0, 0)), "IPv4 /0: 0.0.0.0");
  expect_true(!prefix_match(Address{}, 96, Address{0, 0x100000000ull}), "IPv4 /0: ::1:0:0 outside");
  expect_true(prefix_match(Address{}, 0, Address{~0ull, ~0ull}), "/0 takes every address");

  // IPv6 2001:db8::/32
  const Address doc{0x20010DB800000000ull, 0};
  expect_true(!prefix_match(doc, 32, Address{0x20010DB7FFFFFFFFull, ~0ull}), "2001:db8::/32: below");
  expect_true(prefix_match(doc, 32, doc), "2001:db8::/32: first");
  expect_true(prefix_match(doc, 32, Address{0x20010DB8FFFFFFFFull, ~0ull}), "2001:db8::/32: last");
  expect_true(!prefix_match(doc, 32, Address{0x20010DB900000000ull, 0}), "2001:db8::/32: above");

  // /64 and /65 around the word boundary
  const Address net{0x20010DB800000001ull, 0};
  expect_true(!prefix_match(net, 64, Address{0x20010DB800000000ull, ~0ull}), "/64: below");
  expect_true(prefix_match(net, 64, Address{0x20010DB800000001ull, ~0ull}), "/64: last");
  expect_true(!prefix_match(net, 64, Address{0x20010DB800000002ull, 0}), "/64: above");
  const Address half{0x20010DB800000001ull, 0x8000000000000000ull};
  expect_true(!prefix_match(half, 65, Address{0x20010DB800000001ull, 0x7FFFFFFFFFFFFFFFull}), "/65: below");
  expect_true(prefix_match(half, 65, half), "/65: first");
  expect_true(prefix_match(half, 65, Address{0x20010DB800000001ull, ~0ull}), "/65: last");
  expect_true(!prefix_match(half, 65, Address{0x20010DB800000002ull, 0}), "/65: above");

  // /128 host and /127 at the top of the space
  const Address top{~0ull, ~0ull};
  expect_true(prefix_match(top, 128, top), "/128: ffff..ffff");
  expect_true(!prefix_match(top, 128, top.minus(1)), "/128: one below");
  expect_true(prefix_match(top.minus(1), 127, top), "/127 at the top: last");
  expect_true(!prefix_match(top.minus(1), 127, top.minus(2)), "/127 at the top: below");
  // /1 halves
  expect_true(prefix_match(Address{1ull << 63, 0}, 1, Address{~0ull, 0}), "/1 upper half");
  expect_true(!prefix_match(Address{1ull << 63, 0}, 1, Address{(1ull << 63) - 1, ~0ull}), "/1 just below");
}

// RULES
Key tcp4(Address src, Address dst, uint16_t sport, uint16_t dport, uint8_t port = 0) {
  Key key;
  key.kind = FrameKind::ip;
  key.port = port;
  key.proto = 6;
  key.saddr = src;
  key.daddr = dst;
  key.sport = sport;
  key.dport = dport;
  return key;
}

void test_ranges() {
  section("port range ends");
  Rule rule;
  rule.source_port_low = 1000;
  rule.source_port_high = 2000;
  const Address a = v4(10, 0, 0, 1);
  const Address b = v4(10, 0, 0, 2);
  expect_true(!rule_matches(rule, tcp4(a, b, 999, 80)), "sport 1000-2000: 999");
  expect_true(rule_matches(rule, tcp4(a, b, 1000, 80)), "sport 1000-2000: 1000");
  expect_true(rule_matches(rule, tcp4(a, b, 2000, 80)), "sport 1000-2000: 2000");
  expect_true(!rule_matches(rule, tcp4(a, b, 2001, 80)), "sport 1000-2000: 2001");

  rule = Rule{};
  rule.destination_port_low = 0;
  rule.destination_port_high = 0;
  expect_true(rule_matches(rule, tcp4(a, b, 5, 0)), "dport 0-0: 0");
  expect_true(!rule_matches(rule, tcp4(a, b, 5, 1)), "dport 0-0: 1");
  rule.destination_port_low = 65535;
  rule.destination_port_high = 65535;
  expect_true(!rule_matches(rule, tcp4(a, b, 5, 65534)), "dport 65535-65535: 65534");
  expect_true(rule_matches(rule, tcp4(a, b, 5, 65535)), "dport 65535-65535: 65535");
  rule.destination_port_low = 1;
  rule.destination_port_high = 65535;
  expect_true(!rule_matches(rule, tcp4(a, b, 5, 0)), "dport 1-65535: 0");
  expect_true(rule_matches(rule, tcp4(a, b, 5, 1)), "dport 1-65535: 1");
  rule.destination_port_low = 0;
  rule.destination_port_high = 65534;
  expect_true(rule_matches(rule, tcp4(a, b, 5, 65534)), "dport 0-65534: 65534");
  expect_true(!rule_matches(rule, tcp4(a, b, 5, 65535)), "dport 0-65534: 65535");

  section("port ranges and L4 states");
  Key absent = tcp4(a, b, 0, 0);
  absent.l4 = L4State::absent;
  Key unknown = absent;
  unknown.l4 = L4State::unknown;
  rule = Rule{};
  expect_true(rule_matches(rule, absent), "full ranges take an absent L4");
  expect_true(rule_matches(rule, unknown), "full ranges take an unknown L4");
  rule.destination_port_low = 0;
  rule.destination_port_high = 65534;
  expect_true(!rule_matches(rule, absent), "a range that takes port 0 still needs L4 present (absent)");
  expect_true(!rule_matches(rule, unknown), "a range that takes port 0 still needs L4 present (unknown)");
  rule = Rule{};
  rule.source_port_high = 65534;
  expect_true(!rule_matches(rule, absent), "a partial source range alone needs L4 present");
  rule = Rule{};
  rule.l4_states = kL4Absent;
  expect_true(rule_matches(rule, absent), "state mask absent: absent");
  expect_true(!rule_matches(rule, unknown), "state mask absent: unknown");
  expect_true(!rule_matches(rule, tcp4(a, b, 1, 2)), "state mask absent: present");
  rule.l4_states = kL4Unknown | kL4Present;
  expect_true(rule_matches(rule, unknown), "state mask unknown and present: unknown");
  rule.l4_states = 0;
  expect_true(!rule_matches(rule, tcp4(a, b, 1, 2)), "empty state mask matches nothing");
}

void test_fields() {
  section("versions, protocol, ingress port");
  const Address a = v4(10, 0, 0, 1);
  const Address b = v4(10, 0, 0, 2);
  Key key4 = tcp4(a, b, 1, 2, 3);
  Key key6 = key4;
  key6.ipv6 = true;
  Rule rule;
  rule.versions = kVersionIpv4;
  expect_true(rule_matches(rule, key4), "v4 rule, v4 packet");
  expect_true(!rule_matches(rule, key6), "v4 rule, v6 packet with the same addresses");
  rule.versions = kVersionIpv6;
  expect_true(rule_matches(rule, key6), "v6 rule, v6 packet");
  expect_true(!rule_matches(rule, key4), "v6 rule, v4 packet");
  rule.versions = 0;
  expect_true(!rule_matches(rule, key4), "no version matches nothing");

  rule = Rule{};
  rule.any_protocol = false;
  rule.protocol = 17;
  expect_true(!rule_matches(rule, key4), "proto 17 against TCP");
  rule.protocol = 6;
  expect_true(rule_matches(rule, key4), "proto 6 against TCP");
  rule.any_protocol = true;
  rule.protocol = 17;
  expect_true(rule_matches(rule, key4), "proto any ignores its value");

  rule = Rule{};
  rule.port_mask = 0x8;
  expect_true(rule_matches(rule, key4), "port mask 1000 takes port 3");
  key4.port = 2;
  expect_true(!rule_matches(rule, key4), "port mask 1000 refuses port 2");
  rule.port_mask = 0x4;
  expect_true(rule_matches(rule, key4), "port mask 0100 takes port 2");
  rule.port_mask = 0;
  expect_true(!rule_matches(rule, key4), "empty port mask matches nothing");

  Key non_ip;
  non_ip.kind = FrameKind::non_ip;
  expect_true(!rule_matches(Rule{}, non_ip), "a rule never matches a non-IP frame");
  Key unparsed;
  unparsed.kind = FrameKind::unparsed;
  expect_true(!rule_matches(Rule{}, unparsed), "a rule never matches an unparsed frame");
}

void test_search() {
  section("first match and defaults");
  Program program;
  program.defaults = {0x11, 0x22, 0x33};
  Rule specific;
  specific.versions = kVersionIpv4;
  specific.source = v4(10, 1, 0, 0);
  specific.source_length = 96 + 16;
  specific.action = 7;
  Rule general = specific;
  general.source = v4(10, 0, 0, 0);
  general.source_length = 96 + 8;
  general.action = 9;
  program.rules = {specific, general};
  number_rules(program.rules, 10);
  expect_equal(program.rules[0].priority, 10, "first priority");
  expect_equal(program.rules[1].priority, 20, "second priority");

  const Key inner = tcp4(v4(10, 1, 2, 3), v4(1, 1, 1, 1), 5, 6);
  const Key outer = tcp4(v4(10, 2, 2, 3), v4(1, 1, 1, 1), 5, 6);
  const Key away = tcp4(v4(11, 1, 2, 3), v4(1, 1, 1, 1), 5, 6);
  Verdict verdict = lookup(program, inner);
  expect_equal(unsigned(verdict.outcome), unsigned(Outcome::hit), "10.1.2.3 hits");
  expect_equal(verdict.action, 7, "10.1.2.3 takes the /16 rule");
  expect_equal(verdict.rule_id, 1, "rule ID of the /16 rule");
  verdict = lookup(program, outer);
  expect_equal(verdict.action, 9, "10.2.2.3 takes the /8 rule");
  expect_equal(verdict.rule_id, 2, "rule ID of the /8 rule");
  verdict = lookup(program, away);
  expect_equal(unsigned(verdict.outcome), unsigned(Outcome::miss), "11.1.2.3 misses");
  expect_equal(verdict.action, 0x11, "MISS action");
  Key non_ip;
  non_ip.kind = FrameKind::non_ip;
  verdict = lookup(program, non_ip);
  expect_equal(unsigned(verdict.outcome), unsigned(Outcome::non_ip), "non-IP outcome");
  expect_equal(verdict.action, 0x22, "NON_IP action");
  Key unparsed;
  unparsed.kind = FrameKind::unparsed;
  verdict = lookup(program, unparsed);
  expect_equal(unsigned(verdict.outcome), unsigned(Outcome::unparsed), "unparsed outcome");
  expect_equal(verdict.action, 0x33, "UNPARSED action");

  // The general rule first shadows the specific one
  std::swap(program.rules[0], program.rules[1]);
  number_rules(program.rules, 10);
  expect_equal(lookup(program, inner).action, 9, "shadowed /16 rule");
}

void test_generations() {
  section("generations");
  Generations generations(Defaults{1, 2, 3});
  Key key = tcp4(v4(10, 0, 0, 1), v4(10, 0, 0, 2), 1, 2);
  auto verdict = generations.expect(key, 0, 0);
  expect_true(verdict.has_value(), "reset generation 0 known");
  expect_equal(verdict->unprogrammed, 1, "UNPROGRAMMED before the first COMMIT");
  expect_equal(verdict->action, 1, "reset MISS action");
  expect_true(!generations.expect(key, 1, 0).has_value(), "generation 1 not yet committed");

  Program permit;
  permit.defaults = {5, 6, 7};
  Rule rule;
  rule.action = 0x40;
  permit.rules = {rule};
  number_rules(permit.rules, 1, 77);
  expect_equal(generations.commit(permit), 1, "first COMMIT gives generation 1");
  verdict = generations.expect(key, 1, 0);
  expect_true(verdict.has_value() && verdict->action == 0x40 && verdict->rule_id == 77 && !verdict->unprogrammed,
              "generation 1 verdict");
  expect_true(!generations.expect(key, 0, 1).has_value(), "generation 0 is before the earliest allowed");
  for (unsigned i = 2; i <= 256; ++i) generations.commit(permit);
  expect_equal(generations.current(), 0, "generation wraps after 256 commits");
  verdict = generations.expect(key, 0, 256);
  expect_true(verdict.has_value() && !verdict->unprogrammed, "wrapped generation 0 is a programmed one");
}

// KEYS OF HAND-WRITTEN FRAMES
const std::string kMacs = "020000000001 020000000002";
const std::string kIpv4Tcp = "45000028 00010000 4006 0000 0a010203 c0a80001";
const std::string kTcpPorts = "9c40 0016 00000000 00000000 5002 2000 0000 0000";
const std::string kSrc6 = "20010db8000000000000000000000001";
const std::string kDst6 = "20010db8000000000000000000000002";

std::string ipv6_header(const std::string &next, unsigned payload) {
  char length[8];
  std::snprintf(length, sizeof length, "%04x", payload);
  return "60000000" + std::string(length) + next + "40" + kSrc6 + kDst6;
}

// Destination options of 8 bytes with this next header
std::string options8(const std::string &next) { return next + "00 0104 00000000"; }

void test_keys() {
  section("keys of hand-written frames");
  const std::array<uint16_t, kChunks> tcp4_want = {0x0206, 0x9c40, 0x0016, 0, 0, 0, 0, 0, 0, 0x0a01, 0x0203,
                                                   0,      0,      0,      0, 0, 0, 0xc0a8, 0x0001};
  const auto tcp = padded(hex(kMacs + "0800" + kIpv4Tcp + kTcpPorts));
  expect_chunks(frame_key(tcp, -1, 2, true), tcp4_want, "IPv4 TCP, port 2");
  auto want = tcp4_want;
  want[0] = 0x0006;
  expect_chunks(frame_key(tcp, -1, 2, false), want, "IPv4 TCP, 1x100G mode");

  const auto tagged = padded(hex(kMacs + "88a8 0064 8100 0065 0800" + kIpv4Tcp + kTcpPorts));
  expect_chunks(frame_key(tagged, -1, 2, true), tcp4_want, "IPv4 TCP behind two tags");
  const auto three = padded(hex(kMacs + "8100 0001 8100 0002 8100 0003 0800" + kIpv4Tcp + kTcpPorts));
  Key key = frame_key(three, -1, 1, true);
  expect_equal(unsigned(key.kind), unsigned(FrameKind::unparsed), "three tags are unparsed");
  want = {};
  want[0] = 0x0100;
  expect_chunks(key, want, "three tags: only the port is keyed");
  const auto arp = padded(hex(kMacs + "88a8 0064 8100 0065 0806 0001080006040001"));
  expect_equal(unsigned(frame_key(arp, -1, 0, true).kind), unsigned(FrameKind::non_ip), "ARP behind two tags");

  // Non-first IPv4 fragment (offset 185): absent, protocol kept, no ports
  const auto fragment = padded(hex(kMacs + "0800 45000028 000100b9 4006 0000 0a010203 c0a80001" + kTcpPorts));
  want = tcp4_want;
  want[0] = 0x0A06;
  want[1] = 0;
  want[2] = 0;
  expect_chunks(frame_key(fragment, -1, 2, true), want, "IPv4 non-first fragment");
  // First fragment with MF set is keyed like an unfragmented packet
  const auto first = padded(hex(kMacs + "0800 45000028 00012000 4006 0000 0a010203 c0a80001" + kTcpPorts));
  expect_chunks(frame_key(first, -1, 2, true), tcp4_want, "IPv4 first fragment");
  // ICMP: absent with protocol 1
  const auto icmp = padded(hex(kMacs + "0800 45000028 00010000 4001 0000 0a010203 c0a80001 0800f7ff00000000"));
  want = tcp4_want;
  want[0] = 0x0A01;
  want[1] = 0;
  want[2] = 0;
  expect_chunks(frame_key(icmp, -1, 2, true), want, "IPv4 ICMP");

  // IPv4 headers that cannot be keyed, and cuts
  const auto ihl4 = padded(hex(kMacs + "0800 44000028 00010000 4006 0000 0a010203 c0a80001" + kTcpPorts));
  expect_equal(unsigned(frame_key(ihl4, -1, 0, true).kind), unsigned(FrameKind::unparsed), "IHL 4");
  const auto version6 = padded(hex(kMacs + "0800 65000028 00010000 4006 0000 0a010203 c0a80001" + kTcpPorts));
  expect_equal(unsigned(frame_key(version6, -1, 0, true).kind), unsigned(FrameKind::unparsed),
               "version 6 under ethertype 0x0800");
  const auto full = hex(kMacs + "0800" + kIpv4Tcp + kTcpPorts);
  std::vector<uint8_t> cut(full.begin(), full.begin() + 14 + 19);
  expect_equal(unsigned(frame_key(cut, -1, 0, true).kind), unsigned(FrameKind::unparsed),
               "cut one byte before the end of the destination address");
  cut.assign(full.begin(), full.begin() + 14 + 20 + 3);
  key = frame_key(cut, -1, 0, true);
  want = tcp4_want;
  want[0] = 0x1006;
  want[1] = 0;
  want[2] = 0;
  expect_chunks(key, want, "cut one byte before the end of the ports");
  cut.assign(full.begin(), full.begin() + 14 + 20 + 4);
  want = tcp4_want;
  want[0] = 0x0006;
  expect_chunks(frame_key(cut, -1, 0, true), want, "cut right after the ports");

  // A keep fault up to the close beat makes the frame UNPARSED
  const auto long_tcp = hex(kMacs + "0800" + kIpv4Tcp + kTcpPorts + std::string(80, 'a'));
  expect_equal(close_beat(long_tcp), 1, "IPv4 TCP closes with its ports in beat 1");
  expect_equal(unsigned(frame_key(long_tcp, 0, 0, true).kind), unsigned(FrameKind::unparsed), "fault on beat 0");
  expect_equal(unsigned(frame_key(long_tcp, 1, 0, true).kind), unsigned(FrameKind::unparsed),
               "fault on beat 1, the close beat");
  expect_chunks(frame_key(long_tcp, 2, 0, true), frame_key(long_tcp, -1, 0, true).chunks(),
                "fault on beat 2, after the close beat");
  expect_equal(close_beat(arp), 0, "a non-IP frame closes at its first beat");
  expect_equal(unsigned(frame_key(arp, 0, 0, true).kind), unsigned(FrameKind::unparsed), "non-IP, fault on beat 0");
  expect_equal(unsigned(frame_key(arp, 1, 0, true).kind), unsigned(FrameKind::non_ip), "non-IP, fault on beat 1");
  expect_equal(close_beat(icmp), 1, "IPv4 ICMP closes at beat 1");
  expect_equal(close_beat(ihl4), 0, "an IHL below 5 closes at the first beat");
  expect_equal(unsigned(frame_key(ihl4, 1, 0, true).kind), unsigned(FrameKind::unparsed), "IHL 4, fault on beat 1");

  // IPv6 with 8 bytes of hop-by-hop, then TCP to port 22
  const auto ipv6_hbh = padded(hex(kMacs + "86dd" + ipv6_header("00", 28) + options8("06") + kTcpPorts));
  const std::array<uint16_t, kChunks> ipv6_want = {0x0406, 0x9c40, 0x0016, 0x2001, 0x0db8, 0, 0, 0, 0, 0, 0x0001,
                                                   0x2001, 0x0db8, 0,      0,      0,      0, 0, 0x0002};
  expect_chunks(frame_key(ipv6_hbh, -1, 0, true), ipv6_want, "IPv6 hop-by-hop then TCP");

  // Non-first IPv6 fragment: absent with the fragment's next header
  const auto frag6 = padded(hex(kMacs + "86dd" + ipv6_header("2c", 36) + "11 00 0009 12345678" + kTcpPorts));
  want = ipv6_want;
  want[0] = 0x0C11;
  want[1] = 0;
  want[2] = 0;
  expect_chunks(frame_key(frag6, -1, 0, true), want, "IPv6 non-first fragment of UDP");
  const auto first6 = padded(hex(kMacs + "86dd" + ipv6_header("2c", 28) + "06 00 0001 12345678" + kTcpPorts));
  expect_chunks(frame_key(first6, -1, 0, true), ipv6_want, "IPv6 first fragment of TCP");

  // Seven 8-byte headers (56 bytes) then TCP: walked whole
  std::string chain;
  for (int i = 0; i < 6; ++i) chain += options8("3c");
  chain += options8("06");
  const auto at_limit = padded(hex(kMacs + "86dd" + ipv6_header("3c", 76) + chain + kTcpPorts));
  expect_chunks(frame_key(at_limit, -1, 0, true), ipv6_want, "56 bytes of extension headers, then TCP");
  expect_equal(close_beat(at_limit), 3, "ports after 56 bytes of extension headers close at beat 3");
  expect_equal(unsigned(frame_key(at_limit, 3, 0, true).kind), unsigned(FrameKind::unparsed),
               "fault on the close beat 3");
  if (at_limit.size() > 4 * 32)
    expect_chunks(frame_key(at_limit, 4, 0, true), ipv6_want, "fault on beat 4, after the close beat");
  // Eight of them: still an extension after 56 bytes, unknown with next header 60
  chain.clear();
  for (int i = 0; i < 7; ++i) chain += options8("3c");
  chain += options8("06");
  const auto past_limit = padded(hex(kMacs + "86dd" + ipv6_header("3c", 84) + chain + kTcpPorts));
  want = ipv6_want;
  want[0] = 0x143C;
  want[1] = 0;
  want[2] = 0;
  expect_chunks(frame_key(past_limit, -1, 0, true), want, "64 bytes of extension headers");
  // 48 bytes of hop-by-hop, then 16 of destination options running past byte
  // 56, whose Next Header field (6) is the last one read
  const std::string hbh48 = "3c05 0104" + std::string(88, '0');
  const std::string dst16 = "0601 010c" + std::string(24, '0');
  const auto across = padded(hex(kMacs + "86dd" + ipv6_header("00", 84) + hbh48 + dst16 + kTcpPorts));
  auto across_want = want;
  across_want[0] = 0x1406;
  expect_chunks(frame_key(across, -1, 0, true), across_want, "a header across byte 56");
  // ICMPv6 behind one header: absent with next header 58
  const auto icmp6 = padded(hex(kMacs + "86dd" + ipv6_header("3c", 16) + options8("3a") + "8000 0000 0000 0000"));
  want = ipv6_want;
  want[0] = 0x0C3A;
  want[1] = 0;
  want[2] = 0;
  expect_chunks(frame_key(icmp6, -1, 0, true), want, "ICMPv6 behind destination options");
  // Cut inside the TCP ports behind a header: unknown with next header 6
  const auto frame6 = hex(kMacs + "86dd" + ipv6_header("3c", 28) + options8("06") + kTcpPorts);
  std::vector<uint8_t> short6(frame6.begin(), frame6.begin() + 14 + 40 + 8 + 2);
  want = ipv6_want;
  want[0] = 0x1406;
  want[1] = 0;
  want[2] = 0;
  expect_chunks(frame_key(short6, -1, 0, true), want, "IPv6 cut inside the ports");
  // Cut inside the walk: unknown with the last next header read, that of the
  // header cut short once its first two bytes arrived, else the one naming it
  short6.assign(frame6.begin(), frame6.begin() + 14 + 40 + 2);
  expect_chunks(frame_key(short6, -1, 0, true), want, "IPv6 cut after two bytes of an extension header");
  short6.assign(frame6.begin(), frame6.begin() + 14 + 40 + 1);
  want[0] = 0x143C;
  expect_chunks(frame_key(short6, -1, 0, true), want, "IPv6 cut after one byte of an extension header");
  // A fragment header is read with its offset, four bytes
  const auto frag_first = hex(kMacs + "86dd" + ipv6_header("2c", 28) + "06 00 0000 12345678" + kTcpPorts);
  std::vector<uint8_t> short_frag(frag_first.begin(), frag_first.begin() + 14 + 40 + 3);
  want[0] = 0x142C;
  expect_chunks(frame_key(short_frag, -1, 0, true), want, "IPv6 cut after three bytes of a fragment header");
  short_frag.assign(frag_first.begin(), frag_first.begin() + 14 + 40 + 4);
  want[0] = 0x1406;
  expect_chunks(frame_key(short_frag, -1, 0, true), want, "IPv6 cut after four bytes of a fragment header");
  short6.assign(frame6.begin(), frame6.begin() + 14 + 39);
  expect_equal(unsigned(frame_key(short6, -1, 0, true).kind), unsigned(FrameKind::unparsed),
               "IPv6 cut before the end of the destination address");
  const auto version4 = padded(hex(kMacs + "86dd 4" + ipv6_header("06", 20).substr(1) + kTcpPorts));
  expect_equal(unsigned(frame_key(version4, -1, 0, true).kind), unsigned(FrameKind::unparsed),
               "version 4 under ethertype 0x86DD");
}

// GENERATORS, checked against the model and the frame builder
void test_generators() {
  section("rule-set generators");
  for (gen::Kind kind : gen::kinds()) {
    const std::string name = gen::kind_name(kind);
    for (unsigned count : {1u, 64u, 1024u}) {
      const RuleList rules = gen::generate(kind, count, 7);
      expect_equal(rules.size(), count, name + " size");
      bool rising = true;
      bool legal = true;
      for (size_t i = 0; i < rules.size(); ++i) {
        const Rule &rule = rules[i];
        rising &= i == 0 || rule.priority > rules[i - 1].priority;
        legal &= rule.source_length <= 128 && rule.destination_length <= 128;
        legal &= (rule.source & ~prefix_mask(rule.source_length)) == Address{};
        legal &= (rule.destination & ~prefix_mask(rule.destination_length)) == Address{};
        legal &= rule.source_port_low <= rule.source_port_high && rule.destination_port_low <= rule.destination_port_high;
      }
      expect_true(rising, name + " priorities rise along the list");
      expect_true(legal, name + " fields in range");
      expect_true(gen::generate(kind, count, 7).size() == rules.size(), name + " repeatable");
    }
  }
  expect_equal(gen::fit_kinds().size() + 1, gen::kinds().size(), "every kind but the random one is a fit kind");
  const RuleList firewall = gen::firewall_hosts_services(300, 300, 3);
  expect_equal(firewall.size(), 600, "firewall case: 600 rules");
  expect_equal(firewall[0].source_length, 128, "firewall case: hosts are /32");
  expect_equal(firewall[300].destination_port_low, firewall[300].destination_port_high, "firewall case: one port per service");

  section("edge keys, frames built from them, and the linear search");
  std::mt19937_64 rng(11);
  unsigned frames = 0;
  unsigned round_trip = 0;
  unsigned disagree = 0;
  unsigned hits = 0;
  for (gen::Kind kind : gen::kinds()) {
    const RuleList rules = gen::generate(kind, 256, 5);
    for (const Key &key : frames::edge_keys(rules, rng, 3000)) {
      const frames::Spec spec = frames::spec_for_key(key, rng);
      const Key parsed = frame_key(frames::build(spec), -1, spec.port, true);
      ++frames;
      if (!(parsed == key)) {
        if (++round_trip <= 5)
          std::printf("  %s: key %s, frame keys as %s (%s)\n", gen::kind_name(kind), key.text().c_str(),
                      parsed.text().c_str(), spec.label.c_str());
      }
      const int first = first_match(rules, key);
      disagree += first != lowest_priority_match(rules, key);
      hits += first >= 0;
    }
  }
  expect_equal(round_trip, 0, "frames whose key differs from the key they were built for");
  expect_equal(disagree, 0, "list order and lowest priority disagree");
  expect_true(hits > frames / 4 && hits < frames, "edge keys both hit and miss");
  std::printf("  %u edge frames, %u hits\n", frames, hits);

  section("parser cases");
  unsigned kinds[3] = {};
  unsigned states[3] = {};
  for (const frames::Spec &spec : frames::parser_cases(rng)) {
    const Key key = frame_key(frames::build(spec), -1, spec.port, true);
    ++kinds[unsigned(key.kind)];
    if (key.kind == FrameKind::ip) ++states[unsigned(key.l4)];
  }
  expect_true(kinds[0] && kinds[1] && kinds[2], "parser cases reach IP, non-IP and unparsed");
  expect_true(states[0] && states[1] && states[2], "parser cases reach every L4 state");
  std::printf("  ip %u, non_ip %u, unparsed %u; present %u, absent %u, unknown %u\n", kinds[0], kinds[1], kinds[2],
              states[0], states[1], states[2]);
}


// ROWS AND VERDICT WORDS
uint64_t leaf_word_check() {
  Node leaf;
  leaf.count = 3;
  leaf.slots = {1, 2, 2047};
  return leaf.word();
}

uint64_t inner_word_check() {
  Node inner;
  inner.leaf = false;
  inner.chunk = 18;
  inner.shift = 5;
  inner.width = 11;
  return inner.word();
}

void test_rows() {
  section("verdict, rule and node words");
  Verdict verdict;
  verdict.outcome = Outcome::hit;
  verdict.action = 0x5A;
  verdict.rule_id = 0x1234;
  verdict.generation = 7;
  verdict.l4 = L4State::absent;
  verdict.ipv6 = true;
  verdict.port = 3;
  expect_equal(verdict.pack(), 0x3A1075A1234ull, "verdict word of a hit");
  expect_true(Verdict::unpack(verdict.pack()) == verdict, "verdict word unpacks");
  verdict = Verdict{};
  verdict.outcome = Outcome::unparsed;
  verdict.unprogrammed = true;
  verdict.port = 1;
  expect_equal(verdict.pack(), 0x10C00000000ull, "verdict word of an unparsed frame before the first commit");
  expect_equal(Verdict::unpack(0x3ull << 32).pack(), 1ull << 32, "two outcome bits do not unpack to themselves");

  Rule rule;
  rule.source = Address{0x0123456789ABCDEFull, 0xFEDCBA9876543210ull};
  rule.source_length = 0x80;
  rule.destination_length = 0x60;
  rule.source_port_low = 0x1111;
  rule.source_port_high = 0x2222;
  rule.destination_port_low = 0x3333;
  rule.destination_port_high = 0x4444;
  rule.protocol = 0x55;
  rule.any_protocol = true;
  rule.port_mask = 0x9;
  rule.l4_states = 0x5;
  rule.versions = 0x3;
  rule.priority = 0xABCD;
  rule.rule_id = 0xBEEF;
  rule.action = 0x77;
  const auto words = rule_words(rule);
  expect_equal(words[0], 0x76543210, "word 0 is SADDR bits 31:0");
  expect_equal(words[3], 0x01234567, "word 3 is SADDR bits 127:96");
  expect_equal(words[8], 0x11116080, "word 8 holds SLEN, DLEN and SPORT_LO");
  expect_equal(words[9], 0x33332222, "word 9 holds SPORT_HI and DPORT_LO");
  // DPORT_HI, PROTO 343:336, PROTO_ANY 344, PORT_MASK 348:345, L4_STATES 351:349
  expect_equal(words[10], 0x4444u | 0x55u << 16 | 1u << 24 | 0x9u << 25 | 0x5u << 29, "word 10");
  // VERSIONS 353:352, PRIORITY 369:354, RULE_ID 385:370, ACTION 393:386
  expect_equal(words[11], 0x3u | 0xABCDu << 2 | (0xBEEFu & 0x3FFF) << 18, "word 11");
  expect_equal(words[12], 0xBEEFu >> 14 | 0x77u << 2, "word 12");
  expect_equal(words[13], 0, "word 13 reserved bits");
  // The register header's field positions give the same words
  uint32_t packed[KA_RULE_WORDS] = {};
  for (unsigned w = 0; w < 4; ++w) {
    ka_row_put(packed, KA_RULE_SADDR_LSB + 32 * w, 32, uint32_t(w < 2 ? rule.source.low >> (32 * w) : rule.source.high >> (32 * (w - 2))));
    ka_row_put(packed, KA_RULE_DADDR_LSB + 32 * w, 32, 0);
  }
  ka_row_put(packed, KA_RULE_SLEN_LSB, 8, rule.source_length);
  ka_row_put(packed, KA_RULE_DLEN_LSB, 8, rule.destination_length);
  ka_row_put(packed, KA_RULE_SPORT_LO_LSB, 16, rule.source_port_low);
  ka_row_put(packed, KA_RULE_SPORT_HI_LSB, 16, rule.source_port_high);
  ka_row_put(packed, KA_RULE_DPORT_LO_LSB, 16, rule.destination_port_low);
  ka_row_put(packed, KA_RULE_DPORT_HI_LSB, 16, rule.destination_port_high);
  ka_row_put(packed, KA_RULE_PROTO_LSB, 8, rule.protocol);
  ka_row_put(packed, KA_RULE_PROTO_ANY_LSB, 1, rule.any_protocol);
  ka_row_put(packed, KA_RULE_PORT_MASK_LSB, 4, rule.port_mask);
  ka_row_put(packed, KA_RULE_L4_STATES_LSB, 3, rule.l4_states);
  ka_row_put(packed, KA_RULE_VERSIONS_LSB, 2, rule.versions);
  ka_row_put(packed, KA_RULE_PRIORITY_LSB, 16, rule.priority);
  ka_row_put(packed, KA_RULE_RULE_ID_LSB, 16, rule.rule_id);
  ka_row_put(packed, KA_RULE_ACTION_LSB, 8, rule.action);
  bool same = true;
  for (unsigned w = 0; w < KA_RULE_WORDS; ++w) same &= packed[w] == words[w];
  expect_true(same, "rule words agree with the register header's field positions");
  expect_equal(Node{}.word(), ka_node_leaf(0, 0, 0, 0), "empty leaf agrees with the register header");
  expect_equal(leaf_word_check(), ka_node_leaf(3, 1, 2, 2047), "leaf agrees with the register header");
  expect_equal(inner_word_check(), ka_node_inner(18, 5, 11, 0), "internal node agrees with the register header");

  const Rule back = rule_from_words(words);
  expect_true(rule_text(back) == rule_text(rule) && back.source == rule.source, "rule words unpack");

  Node leaf;
  leaf.count = 3;
  leaf.slots = {1, 2, 2047};
  expect_equal(leaf.word(), 1ull << 38 | 3ull << 33 | 2047ull << 22 | 2ull << 11 | 1, "leaf word");
  expect_equal(Node{}.word() >> 32, 0x40, "the high word 0x40 is an empty leaf");
  Node inner;
  inner.leaf = false;
  inner.chunk = 18;
  inner.shift = 5;
  inner.width = 11;
  inner.base = 0;
  expect_equal(inner.word(), 18ull << 20 | 5ull << 16 | 11ull << 12, "internal node word");
  expect_true(inner.legal_inner(0), "chunk 18, shift 5, width 11 is legal");
  expect_true(!inner.legal_inner(7), "an internal node at level 7 is not");
  inner.shift = 6;
  expect_true(!inner.legal_inner(1), "shift 6 with width 11 passes bit 15");
  inner.shift = 0;
  inner.width = 4;
  inner.base = 8;
  expect_true(!inner.legal_inner(1), "base 8 is not a multiple of 16");
  inner.base = 16;
  expect_true(inner.legal_inner(1), "base 16 with width 4");
  inner.chunk = 19;
  expect_true(!inner.legal_inner(1), "chunk 19");
  inner.chunk = 0;
  inner.width = 0;
  expect_true(!inner.legal_inner(1), "width 0");
  inner.width = 12;
  inner.base = 0;
  expect_true(!inner.legal_inner(1), "width 12");
}

// CANDIDATE WALK OF HAND-BUILT AND GENERATED TREES
void test_walk() {
  section("candidate walk");
  Image image;
  image.defaults = {0x10, 0x20, 0x30};
  image.quota = {2, 1};
  // T0 root cuts source bits 31:28 (chunk 9, shift 12, width 4) into level 1 at 16
  Node root;
  root.leaf = false;
  root.chunk = 9;
  root.shift = 12;
  root.width = 4;
  root.base = 16;
  image.roots[0] = root.word();
  for (unsigned i = 0; i < 16; ++i) image.write_node(1, 16 + i, Node{});
  Rule ten;
  ten.source = v4(10, 0, 0, 0);
  ten.source_length = 104;
  ten.priority = 5;
  ten.rule_id = 1;
  ten.action = 0xA;
  Rule any;
  any.priority = 9;
  any.rule_id = 2;
  any.action = 0xB;
  image.rules[100] = ten;
  image.rules[101] = any;
  Node leaf;
  leaf.count = 2;
  leaf.slots = {101, 100, 0};
  image.write_node(1, 16 + 0, leaf);  // 0.0.0.0/4 holds 10/8
  Node t1;
  t1.count = 1;
  t1.slots = {101, 0, 0};
  image.roots[1] = t1.word();

  const Key key10 = tcp4(v4(10, 1, 1, 1), v4(1, 1, 1, 1), 1, 2);
  auto verdict = walk_lookup(image, key10);
  expect_true(verdict && verdict->rule_id == 1 && !verdict->node_error, "10.1.1.1: lowest priority of three candidates");
  verdict = walk_lookup(image, tcp4(v4(20, 1, 1, 1), v4(1, 1, 1, 1), 1, 2));
  expect_true(verdict && verdict->rule_id == 2, "20.1.1.1: T1's rule");

  // A leaf above its quota ends that walk as an empty leaf with the error flag
  image.quota = {1, 1};
  verdict = walk_lookup(image, key10);
  expect_true(verdict && verdict->rule_id == 2 && verdict->node_error, "T0 leaf above quota 1");
  image.quota = {2, 0};
  verdict = walk_lookup(image, key10);
  expect_true(verdict && verdict->rule_id == 1 && verdict->node_error, "T1 root leaf above quota 0");
  image.quota = {2, 1};
  // An illegal internal node in level 1
  Node bad;
  bad.leaf = false;
  bad.chunk = 25;
  bad.width = 14;
  image.nodes[1][16] = int64_t(bad.word());
  verdict = walk_lookup(image, key10);
  expect_true(verdict && verdict->rule_id == 2 && verdict->node_error, "chunk 25, width 14 in level 1");
  image.nodes[1][16] = -1;
  expect_true(!walk_lookup(image, key10).has_value(), "a row never written leaves the walk unknown");

  section("test programs against the linear search");
  std::mt19937_64 rng(23);
  unsigned built = 0;
  unsigned keys = 0;
  unsigned wrong = 0;
  unsigned tried = 0;
  for (gen::Kind kind : gen::kinds()) {
    for (unsigned arena = 0; arena < 4; ++arena) {
      ++tried;
      const RuleList rules = gen::generate(kind, arena < 2 ? 12 : 40, 40 + arena);
      build::Options options;
      options.arena = arena % 2;
      const build::Built program = build::compile(rules, options);
      if (!program.fits) {
        std::printf("  %s, %zu rules: does not fit (%s)\n", gen::kind_name(kind), rules.size(),
                    program.reason.c_str());
        continue;
      }
      ++built;
      Program list;
      list.rules = rules;
      list.defaults = {1, 2, 3};
      const Image image = program.apply(Image{}, list.defaults);
      for (const Key &key : frames::edge_keys(rules, rng, 2000)) {
        ++keys;
        const auto walked = walk_lookup(image, key);
        if (!walked || *walked != lookup(list, key)) {
          if (++wrong <= 5)
            std::printf("  %s: %s walks to %s, list gives %s\n", gen::kind_name(kind), key.text().c_str(),
                        walked ? walked->text().c_str() : "unknown", lookup(list, key).text().c_str());
        }
      }
    }
  }
  expect_true(built * 2 >= tried, "most small generated sets build");
  expect_equal(wrong, 0, "keys whose walk differs from the linear search");
  std::printf("  %u programs, %u keys\n", built, keys);
}

}  // namespace

int main() {
  test_addresses();
  test_prefixes();
  test_ranges();
  test_fields();
  test_search();
  test_generations();
  test_keys();
  test_generators();
  test_rows();
  test_walk();
  std::printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
