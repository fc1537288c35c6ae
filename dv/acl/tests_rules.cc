#include "ka_util.h"
#include "kt_acl_regs.h"

namespace ka_tb {

namespace {

using ka::Rule;

constexpr uint8_t kDeny = ka::gen::kDeny;
constexpr uint8_t kPermit = ka::gen::kPermit;

// Programs of a list, each in the arena the previous one left free
class Programs {
 public:
  explicit Programs(Env &env) : env_(env) {}

  void load(const Compiled &compiled, const ka::Defaults &defaults, const std::vector<Frame> &frames) {
    const ka::Program program = program_of(compiled.rules, defaults);
    check_program(env_, compiled.built, program, frames);
    // The arena was reached by the program before the live one, retired once
    // the last commit returned and STATUS shows OLD_LIVE clear
    if (env_.commits() > 0) env_.wait_old_retired();
    env_.load(compiled.built, program);
  }
  unsigned next_arena() { return arena_++ % 2; }

 private:
  Env &env_;
  unsigned arena_ = 0;
};

Rule tcp_port(uint16_t port, uint8_t action, uint16_t id) {
  Rule rule;
  rule.any_protocol = false;
  rule.protocol = 6;
  rule.destination_port_low = port;
  rule.destination_port_high = port;
  rule.action = action;
  rule.rule_id = id;
  return rule;
}

std::vector<Frame> with_label(const std::vector<Frame> &frames, const std::string &part) {
  std::vector<Frame> chosen;
  for (const Frame &frame : frames)
    if (frame.label.find(part) != std::string::npos) chosen.push_back(frame);
  return chosen;
}

void append(std::vector<Frame> &to, const std::vector<Frame> &from) { to.insert(to.end(), from.begin(), from.end()); }

// A short list in the T0 root leaf, with every frame checked against it
void root_leaf_run(Env &env, ka::RuleList rules, const ka::Defaults &defaults, const std::vector<Frame> &frames) {
  ka::number_rules(rules, 7);
  const ka::Program program = program_of(rules, defaults);
  const ka::build::Built built = ka::build::root_leaf(rules, 100 + 3 * unsigned(env.commits() % 2));
  check_program(env, built, program, frames);
  if (env.commits() > 0) env.wait_old_retired();
  env.load(built, program);
  run(env, frames);
}

}  // namespace

// ROOT LEAF PROGRAMS OF RANDOM RULES
KA_TEST(rules, acl_root_leaf) {
  std::mt19937_64 &rng = env.rng();
  env.set_port_mode(true);
  random_flow_control(env);
  for (unsigned round = 0; round < 12; ++round) {
    const unsigned count = 1 + round % 3;
    ka::RuleList rules = ka::gen::generate(ka::gen::Kind::random_fields, count, rng());
    std::vector<Frame> frames = edge_frames(rules, rng, 300);
    append(frames, parser_frames(rng));
    shuffle(frames, rng);
    root_leaf_run(env, rules, {uint8_t(rng()), uint8_t(rng()), uint8_t(rng())}, frames);
  }
  full_flow(env);
  env.check_counters();
}

// TWO-TREE PROGRAMS OF EVERY GENERATED KIND (A1)
KA_TEST(rules, acl_two_trees) {
  std::mt19937_64 &rng = env.rng();
  Programs programs(env);
  random_flow_control(env);
  for (unsigned round = 0; round < 2 * ka::gen::kinds().size(); ++round) {
    const ka::gen::Kind kind = ka::gen::kinds()[round % ka::gen::kinds().size()];
    const Compiled compiled = compile_kind(kind, 64, rng(), programs.next_arena());
    env.note("%s: %zu rules, %zu node rows, depth %u", ka::gen::kind_name(kind), compiled.rules.size(),
             compiled.built.nodes.size(), compiled.built.depth);
    std::vector<Frame> frames = edge_frames(compiled.rules, rng, 1500);
    append(frames, parser_frames(rng));
    shuffle(frames, rng);
    programs.load(compiled, {uint8_t(rng()), uint8_t(rng()), uint8_t(rng())}, frames);
    run(env, frames);
  }
  full_flow(env);
  env.check_counters();
}

// THE FIREWALL SET OF THE REVIEW: 300 BLOCKED HOSTS, 300 SERVICES (A1)
KA_TEST(rules, acl_firewall) {
  std::mt19937_64 &rng = env.rng();
  Compiled compiled;
  compiled.rules = ka::gen::firewall_hosts_services(300, 300, rng());
  compiled.built = ka::build::compile(compiled.rules, ka::build::Options{});
  if (!compiled.built.fits) throw Abort{"the firewall set does not fit the harness's tree builder: " +
                                        compiled.built.reason};
  env.note("firewall: %zu node rows, depth %u", compiled.built.nodes.size(), compiled.built.depth);

  // Blocked hosts to services, services from clean hosts, and the edges
  std::vector<Frame> frames = edge_frames(compiled.rules, rng, 4000);
  for (unsigned i = 0; i < 1000; ++i) {
    const Rule &host = compiled.rules[rng() % 300];
    const Rule &service = compiled.rules[300 + rng() % 300];
    ka::frames::Spec spec;
    spec.saddr = i % 2 ? ka::Address(host.source) : ka::Address::ipv4(0x0B000000u | uint32_t(rng() & 0xFFFF));
    spec.daddr = service.destination;
    spec.proto = 6;
    spec.sport = uint16_t(rng());
    spec.dport = i % 3 ? service.destination_port_low : uint16_t(rng());
    spec.port = uint8_t(rng() & 3);
    frames.push_back(frame_of(spec));
  }
  shuffle(frames, rng);
  Programs programs(env);
  programs.load(compiled, {kDeny, kPermit, kDeny}, frames);
  random_flow_control(env);
  run(env, frames, 2000000);
  full_flow(env);
  env.check_counters();
}

// RANDOM AND ADVERSARIAL LISTS
KA_TEST(rules, acl_random) {
  std::mt19937_64 &rng = env.rng();
  Programs programs(env);
  for (unsigned round = 0; round < 30; ++round) {
    const ka::gen::Kind kind = ka::gen::kinds()[rng() % ka::gen::kinds().size()];
    const Compiled compiled = compile_kind(kind, 8 + unsigned(rng() % 56), rng(), programs.next_arena());
    std::vector<Frame> frames = edge_frames(compiled.rules, rng, 600);
    append(frames, small_frames(rng, 100));
    if (round % 3 == 0) append(frames, parser_frames(rng));
    shuffle(frames, rng);
    env.set_port_mode(round % 2);
    programs.load(compiled, {uint8_t(rng()), uint8_t(rng()), uint8_t(rng())}, frames);
    if (round % 2)
      random_flow_control(env);
    else
      full_flow(env);
    run(env, frames);
  }
  full_flow(env);
  env.check_counters();
}

KA_TEST(rules, acl_adversarial) {
  std::mt19937_64 &rng = env.rng();
  Programs programs(env);
  random_flow_control(env);
  for (unsigned round = 0; round < 24; ++round) {
    const Compiled compiled =
        compile_kind(ka::gen::Kind::random_fields, 6 + unsigned(rng() % 20), rng(), programs.next_arena());
    std::vector<Frame> frames = edge_frames(compiled.rules, rng, 800);
    shuffle(frames, rng);
    programs.load(compiled, {uint8_t(rng()), uint8_t(rng()), uint8_t(rng())}, frames);
    run(env, frames);
  }
  full_flow(env);
  env.check_counters();
}

// IPV6 EXTENSION HEADERS (A2): [deny tcp dport 22; unknown L4; permit ipv6 any]
KA_TEST(rules, acl_ext_headers) {
  std::mt19937_64 &rng = env.rng();
  Rule unknown;
  unknown.l4_states = 1u << KA_L4_UNKNOWN;
  unknown.action = 0x55;
  unknown.rule_id = 2;
  Rule ipv6;
  ipv6.versions = ka::kVersionIpv6;
  ipv6.action = kPermit;
  ipv6.rule_id = 3;
  std::vector<Frame> frames = trace(env, "acl_ext");
  append(frames, with_label(parser_frames(rng), "ext"));
  append(frames, with_label(parser_frames(rng), "chain"));
  append(frames, with_label(parser_frames(rng), "header"));

  // An IPv6 TCP SYN to port 22 behind each header and chain length
  for (uint8_t type : {0, 43, 44, 60}) {
    for (unsigned headers = 1; headers <= 8; ++headers) {
      ka::frames::Spec spec;
      spec.ipv6 = true;
      spec.saddr = {0x20010DB800000000ull, rng()};
      spec.daddr = {0x20010DB800000000ull, 22};
      spec.proto = 6;
      spec.sport = uint16_t(rng());
      spec.dport = 22;
      spec.extensions.assign(headers, {type, 8, 0});
      frames.push_back(frame_of(spec));
    }
  }
  env.set_port_mode(true);
  random_flow_control(env);
  root_leaf_run(env, {tcp_port(22, kDeny, 1), unknown, ipv6}, {0x10, 0x20, 0x30}, frames);
  full_flow(env);
  env.check_counters();
}

// FRAGMENTS OF BOTH VERSIONS (A2)
KA_TEST(rules, acl_fragments) {
  std::mt19937_64 &rng = env.rng();
  Rule absent_tcp;
  absent_tcp.any_protocol = false;
  absent_tcp.protocol = 6;
  absent_tcp.l4_states = 1u << KA_L4_ABSENT;
  absent_tcp.action = 0x41;
  absent_tcp.rule_id = 11;
  Rule udp_range;
  udp_range.any_protocol = false;
  udp_range.protocol = 17;
  udp_range.destination_port_low = 0;
  udp_range.destination_port_high = 65534;
  udp_range.action = 0x42;
  udp_range.rule_id = 12;
  std::vector<Frame> frames = trace(env, "acl_frag");
  append(frames, with_label(parser_frames(rng), "frag"));
  append(frames, with_label(parser_frames(rng), "v4_df"));
  random_flow_control(env);
  root_leaf_run(env, {absent_tcp, udp_range, tcp_port(22, kDeny, 13)}, {0x01, 0x02, 0x03}, frames);
  full_flow(env);
  env.check_counters();
}

// VLAN TAGS, 0 TO 3, NON-IP AND UNPARSED FRAMES (A2)
KA_TEST(rules, acl_vlan_tags) {
  std::mt19937_64 &rng = env.rng();
  Rule port_two;
  port_two.port_mask = 0x4;
  port_two.action = 0x62;
  port_two.rule_id = 21;
  std::vector<Frame> frames = trace(env, "acl_vlan");
  append(frames, trace(env, "acl_unparsed"));
  append(frames, with_label(parser_frames(rng), "vlan"));
  append(frames, with_label(parser_frames(rng), "non_ip"));
  for (bool port_mode : {false, true}) {
    env.set_port_mode(port_mode);
    random_flow_control(env);
    root_leaf_run(env, {port_two, tcp_port(22, kDeny, 22)}, {0x71, 0x72, 0x73}, frames);
  }
  full_flow(env);
  env.check_counters();
}

// EACH L4 STATE, AND PORT RANGES AGAINST STATES OTHER THAN PRESENT
KA_TEST(rules, acl_l4_states) {
  std::mt19937_64 &rng = env.rng();
  std::vector<Frame> frames = parser_frames(rng);
  append(frames, trace(env, "acl_cut"));
  append(frames, trace(env, "acl_no_l4"));
  env.set_port_mode(true);
  random_flow_control(env);
  for (unsigned state = 0; state < 3; ++state) {
    Rule one;
    one.l4_states = uint8_t(1u << state);
    one.action = uint8_t(0x80 + state);
    one.rule_id = uint16_t(30 + state);
    // A range that takes port 0 still needs L4 present
    Rule range = one;
    range.l4_states = ka::kL4Any;
    range.source_port_low = 0;
    range.source_port_high = 65534;
    range.action = 0x90;
    range.rule_id = 40;
    root_leaf_run(env, {range, one}, {0xA0, 0xA1, 0xA2}, frames);
  }
  full_flow(env);
  env.check_counters();
}

// ILLEGAL NODES AND LEAVES OVER QUOTA (A8)
KA_TEST(rules, acl_illegal_nodes) {
  std::mt19937_64 &rng = env.rng();
  // T0 cuts source bits 31:28 into leaves of three rules, T1 is a root leaf
  // of two. With quota (1, 2) every T0 leaf is over its quota.
  ka::Node root;
  root.leaf = false;
  root.chunk = 9;
  root.shift = 12;
  root.width = 4;
  root.base = 32;
  ka::RuleList rules;
  for (unsigned i = 0; i < 5; ++i) {
    Rule rule = ka::gen::generate(ka::gen::Kind::random_fields, 1, rng())[0];
    rule.priority = uint16_t(10 * (i + 1));
    rule.rule_id = uint16_t(200 + i);
    rules.push_back(rule);
    env.write_rule(400 + i, rule);
  }
  for (unsigned i = 0; i < 16; ++i) {
    ka::Node leaf;
    leaf.count = 3;
    leaf.slots = {400, 401, 402};
    env.write_node(1, 32 + i, leaf);
  }
  ka::Node t1;
  t1.count = 2;
  t1.slots = {403, 404, 0};
  env.write_root(0, root);
  env.write_root(1, t1);
  const ka::Defaults defaults{0x0E, 0x0F, 0x1E};
  env.write_defaults(defaults);
  std::vector<Frame> frames = edge_frames(rules, rng, 400);
  append(frames, small_frames(rng, 100));
  shuffle(frames, rng);
  random_flow_control(env);
  for (auto quota : {std::array<unsigned, 2>{1, 2}, {3, 0}, {0, 3}, {3, 0}}) {
    env.write_quota(quota[0], quota[1]);
    env.commit(program_of(rules, defaults), env.image());
    run(env, frames);
  }

  // Internal nodes with fields that no write accepts, placed past the checks
  const uint64_t illegal[] = {ka_node_inner(25, 0, 14, 0), ka_node_inner(3, 0, 0, 0), ka_node_inner(3, 8, 9, 0),
                              ka_node_inner(3, 0, 4, 8)};
  for (unsigned i = 0; i < 16; ++i) env.backdoor_node(1, 64 + i, illegal[i % 4]);
  root.base = 64;
  env.write_root(0, root);
  env.write_quota(1, 2);
  ka::Image image = env.image();
  for (unsigned i = 0; i < 16; ++i) image.nodes[1][64 + i] = int64_t(illegal[i % 4]);
  env.commit(program_of(rules, defaults), image);
  run(env, frames);
  full_flow(env);
  env.check_counters();
}

}  // namespace ka_tb

namespace ka_tb {

// KEEP FAULTS: a fault up to the close beat makes the frame UNPARSED, a later one is ignored
KA_TEST(rules, acl_keep_faults) {
  std::mt19937_64 &rng = env.rng();
  std::vector<Frame> frames;
  static const uint32_t faults[] = {0x0000FFFFu, 0x00FF00FFu, 0xFFFFFFFEu, 0x7FFFFFFFu, 0x0u, 0x80000000u};
  for (unsigned i = 0; i < 400; ++i) {
    ka::frames::Spec spec;
    spec.ipv6 = i % 2;
    spec.saddr = spec.ipv6 ? ka::Address{0x20010DB800000000ull, rng()} : ka::Address::ipv4(uint32_t(rng()));
    spec.daddr = spec.ipv6 ? ka::Address{0x20010DB800000000ull, rng()} : ka::Address::ipv4(uint32_t(rng()));
    spec.sport = uint16_t(rng());
    spec.dport = uint16_t(rng() % 64);
    spec.vlans.assign(rng() % 3, 0x8100);
    if (spec.ipv6 && rng() % 2) spec.extensions = {{60, 8 * unsigned(1 + rng() % 6), 0}};
    if (!spec.ipv6 && rng() % 2) spec.ihl = 6 + unsigned(rng() % 10);
    spec.payload = unsigned(rng() % 300);
    Frame frame = frame_of(spec);
    frame.keep_beat = int(rng() % std::min<unsigned>(frame.beats(), 6));
    frame.keep_value = faults[rng() % 6];
    frames.push_back(frame);
  }
  ka::Rule low_ports;
  low_ports.destination_port_low = 0;
  low_ports.destination_port_high = 31;
  low_ports.action = 0x31;
  low_ports.rule_id = 1;
  ka::Rule unknown;
  unknown.l4_states = 1u << KA_L4_UNKNOWN;
  unknown.action = 0x32;
  unknown.rule_id = 2;
  random_flow_control(env);
  root_leaf_run(env, {low_ports, unknown}, {0x40, 0x41, 0x42}, frames);
  full_flow(env);
  env.check_counters();
}

}  // namespace ka_tb

namespace ka_tb {

// CTRL WRITES IN TRAFFIC: each frame keys its port in the mode of its first beat
KA_TEST(rules, acl_port_mode_writes) {
  std::mt19937_64 &rng = env.rng();
  ka::RuleList rules;
  for (unsigned port = 0; port < 3; ++port) {
    ka::Rule rule;
    rule.port_mask = uint8_t(1u << port);
    rule.action = uint8_t(0x50 + port);
    rules.push_back(rule);
  }
  ka::number_rules(rules, 4, 60);
  const ka::Program program = program_of(rules, {0x5F, 0x5E, 0x5D});
  env.load(ka::build::root_leaf(rules, 30), program);
  std::vector<Frame> frames = small_frames(rng, 3000);
  env.send(frames);
  while (!env.source().idle()) {
    if (env.apb_idle()) env.post(true, KA_REG_CTRL, uint32_t(rng() & 1));
    env.step();
  }
  env.drain();
  env.check_counters();
}

}  // namespace ka_tb
