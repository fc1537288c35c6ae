#include "ka_util.h"
#include "kt_acl_regs.h"

namespace ka_tb {

namespace {

using ka::Rule;

Rule prefix_rule(uint32_t address, unsigned length, uint8_t action, uint16_t id) {
  Rule rule;
  rule.versions = ka::kVersionIpv4;
  rule.source = ka::Address::ipv4(address);
  rule.source_length = uint8_t(96 + length);
  rule.action = action;
  rule.rule_id = id;
  return rule;
}

// Frames from 10.1/16, elsewhere in 10/8 and from 192.168/16
std::vector<Frame> review_frames(std::mt19937_64 &rng, size_t count) {
  std::vector<Frame> frames = small_frames(rng, count);
  static const uint32_t bases[] = {0x0A010000, 0x0A020000, 0xC0A80000};
  for (size_t i = 0; i < frames.size(); ++i) {
    ka::frames::Spec spec;
    spec.saddr = ka::Address::ipv4(bases[i % 3] | uint32_t(rng() & 0xFFFF));
    spec.daddr = ka::Address::ipv4(uint32_t(rng()));
    spec.sport = uint16_t(rng());
    spec.dport = 80;
    spec.payload = 6;
    frames[i] = frame_of(spec);
  }
  return frames;
}

// Rows of a root-leaf program in slots `first_slot` onwards, and its shadows
ka::build::Built root_program(Env &env, const ka::RuleList &rules, unsigned first_slot) {
  ka::build::Built built = ka::build::root_leaf(rules, first_slot);
  env.write_rows(built);
  return built;
}

void write_shadows(Env &env, const ka::build::Built &built, const ka::Defaults &defaults) {
  env.write_root(0, built.roots[0]);
  env.write_root(1, built.roots[1]);
  env.write_quota(built.quota[0], built.quota[1]);
  env.write_defaults(defaults);
}

// Keep the source busy until `done`
void keep_sending(Env &env, std::mt19937_64 &rng, const std::function<bool()> &done, uint64_t limit = 200000) {
  const uint64_t end = env.cycle() + limit;
  while (!done()) {
    if (env.cycle() > end) throw Abort{"updates did not finish under traffic"};
    if (env.source().pending() < 16) env.send(review_frames(rng, 16));
    env.step();
  }
}

}  // namespace

// DEFAULTS COMMITTED BETWEEN BACK-TO-BACK PACKETS (A4)
KA_TEST(updates, acl_default_commit) {
  std::mt19937_64 &rng = env.rng();
  // Old list [deny 10/8] with MISS permit, new list [permit 10.1/16] with MISS deny
  ka::RuleList old_rules = {prefix_rule(0x0A000000, 8, ka::gen::kDeny, 1)};
  ka::RuleList new_rules = {prefix_rule(0x0A010000, 16, ka::gen::kPermit, 2)};
  ka::number_rules(old_rules, 1, 1);
  ka::number_rules(new_rules, 1, 2);
  const ka::Defaults old_defaults{ka::gen::kPermit, 0x21, 0x31};
  const ka::Defaults new_defaults{ka::gen::kDeny, 0x22, 0x32};
  const ka::build::Built old_built = root_program(env, old_rules, 10);
  const ka::build::Built new_built = root_program(env, new_rules, 20);
  write_shadows(env, old_built, old_defaults);
  env.commit(program_of(old_rules, old_defaults));

  // Back-to-back frames at full rate; commits posted one after another, each
  // switching list and defaults, so that generations change between packets
  env.source().set_pacing(Pacing::back_to_back, 0, env.cycle());
  for (unsigned round = 0; round < 40; ++round) {
    const bool to_new = round % 2 == 0;
    const ka::build::Built &built = to_new ? new_built : old_built;
    const ka::Defaults &defaults = to_new ? new_defaults : old_defaults;
    // Shadows written while the other program is live, then committed
    std::vector<unsigned> handles;
    const uint64_t root = built.roots[0].word();
    handles.push_back(env.post(true, KA_REG_ROOT_LO(0), KA_NODE_LO(root)));
    handles.push_back(env.post(true, KA_REG_ROOT_HI(0), KA_NODE_HI(root)));
    handles.push_back(env.post(true, KA_REG_MISS_ACTION, defaults.miss));
    handles.push_back(env.post(true, KA_REG_NON_IP_ACTION, defaults.non_ip));
    handles.push_back(env.post(true, KA_REG_UNPARSED_ACTION, defaults.unparsed));
    const unsigned commit = env.post_commit(program_of(to_new ? new_rules : old_rules, defaults));
    keep_sending(env, rng, [&] { return env.posted_done(commit); });
    for (unsigned handle : handles) env.expect(!env.posted(handle).slverr, "shadow write got PSLVERR");
    env.expect(!env.posted(commit).slverr, "COMMIT got PSLVERR");
    env.step(rng() % 40);
  }
  env.drain();
  env.note("commit access phase up to %llu cycles", (unsigned long long)env.figures().commit_wait_max);
  env.check_counters();
}

// THE SAME WHILE A RULE ROW IS PENDING (A4)
KA_TEST(updates, acl_commit_pending_rule) {
  std::mt19937_64 &rng = env.rng();
  ka::RuleList rules = {prefix_rule(0x0A000000, 8, ka::gen::kDeny, 1)};
  ka::number_rules(rules, 1, 1);
  ka::build::Built built = root_program(env, rules, 0);
  write_shadows(env, built, {ka::gen::kPermit, 1, 2});
  env.commit(program_of(rules, {ka::gen::kPermit, 1, 2}));

  // Leaves of three rules keep every rule read busy, so a row waits for a
  // free or forced slot while the commit behind it waits for the row
  for (unsigned round = 0; round < 24; ++round) {
    ka::RuleList next;
    for (unsigned i = 0; i < 3; ++i)
      next.push_back(prefix_rule(uint32_t(rng()) & 0xFFFF0000u, 8 + unsigned(rng() % 17), uint8_t(rng()),
                                 uint16_t(100 + 3 * round + i)));
    ka::number_rules(next, 5, uint16_t(100 + 3 * round));
    const unsigned slot = 16 * (1 + round % 2);
    const ka::Defaults defaults{uint8_t(rng()), uint8_t(rng()), uint8_t(rng())};
    ka::build::Built program = ka::build::root_leaf(next, slot);
    // Every word posted at once: the last rule word and COMMIT follow each other
    std::vector<unsigned> handles;
    for (unsigned i = 0; i < 3; ++i) {
      const auto words = ka::rule_words(next[i]);
      handles.push_back(env.post(true, KA_REG_RULE_SLOT, slot + i));
      for (unsigned w = 0; w < KA_RULE_WORDS; ++w) handles.push_back(env.post(true, uint16_t(KA_REG_RULE_WORD(w)), words[w]));
    }
    const uint64_t root = program.roots[0].word();
    handles.push_back(env.post(true, KA_REG_ROOT_LO(0), KA_NODE_LO(root)));
    handles.push_back(env.post(true, KA_REG_ROOT_HI(0), KA_NODE_HI(root)));
    handles.push_back(env.post(true, KA_REG_QUOTA, KA_QUOTA_WORD(3, 0)));
    handles.push_back(env.post(true, KA_REG_MISS_ACTION, defaults.miss));
    handles.push_back(env.post(true, KA_REG_NON_IP_ACTION, defaults.non_ip));
    handles.push_back(env.post(true, KA_REG_UNPARSED_ACTION, defaults.unparsed));
    const unsigned commit = env.post_commit(program_of(next, defaults));
    keep_sending(env, rng, [&] { return env.posted_done(commit); });
    for (unsigned handle : handles) env.expect(!env.posted(handle).slverr, "row or shadow write got PSLVERR");
    // The slots of the other arena are free once OLD_LIVE has been seen clear
    env.wait_old_retired();
  }
  env.drain();
  env.figure("COMMIT access phase, longest", double(env.figures().commit_wait_max), "cycles");
  env.figure("last row word access phase, longest", double(env.figures().last_word_wait_max), "cycles");
  env.expect(env.figures().commit_wait_max <= 224, "a COMMIT waited %llu cycles, above the specification's 224",
             (unsigned long long)env.figures().commit_wait_max);
  env.check_counters();
}

// COMMITS BETWEEN BACK-TO-BACK PACKETS: two programs written once, committed in turn
KA_TEST(updates, acl_commit_back_to_back) {
  std::mt19937_64 &rng = env.rng();
  const Compiled first = compile_kind(ka::gen::Kind::acl_like, 40, rng(), 0);
  const Compiled second = compile_kind(ka::gen::Kind::ipv6_heavy, 40, rng(), 1);
  const ka::Defaults defaults[2] = {{1, 2, 3}, {4, 5, 6}};
  std::vector<Frame> frames = edge_frames(first.rules, rng, 800);
  for (const Frame &frame : edge_frames(second.rules, rng, 800)) frames.push_back(frame);
  shuffle(frames, rng);
  const ka::Program programs[2] = {program_of(first.rules, defaults[0]), program_of(second.rules, defaults[1])};
  check_program(env, first.built, programs[0], frames);
  check_program(env, second.built, programs[1], frames);
  env.write_rows(first.built);
  env.write_rows(second.built);

  env.send(frames);
  for (unsigned round = 0; !env.source().idle(); ++round) {
    const ka::build::Built &built = round % 2 ? second.built : first.built;
    write_shadows(env, built, defaults[round % 2]);
    env.commit(programs[round % 2]);
  }
  env.drain();
  env.check_counters();
}

// UPDATE STORM UNDER LINE-RATE TRAFFIC: rows and commits as fast as APB allows
KA_TEST(updates, acl_update_storm) {
  std::mt19937_64 &rng = env.rng();
  env.source().set_pacing(Pacing::line_rate, 0, env.cycle());
  env.clear_figures();
  unsigned arena = 0;
  for (unsigned round = 0; round < 20; ++round) {
    const Compiled compiled = compile_kind(ka::gen::kinds()[round % ka::gen::kinds().size()], 24, rng(), arena);
    const ka::Program program = program_of(compiled.rules, {uint8_t(rng()), uint8_t(rng()), uint8_t(rng())});
    std::vector<Frame> frames = edge_frames(compiled.rules, rng, 400);
    check_program(env, compiled.built, program, frames);
    env.send(frames);
    if (round) env.wait_old_retired();
    env.load(compiled.built, program);
    arena ^= 1;
    if (env.source().pending() < 64) env.send(small_frames(rng, 64));
  }
  env.drain();
  env.figure("input stall cycles, line rate during updates", double(env.figures().in_stalls), "cycles");
  env.expect(env.figures().in_stalls == 0, "%llu input stall cycles at line rate during updates",
             (unsigned long long)env.figures().in_stalls);
  env.check_counters();
}

// RESET IN MID-UPDATE, THEN THE FULL PROGRAM AGAIN (A5)
KA_TEST(updates, acl_reset_mid_update) {
  std::mt19937_64 &rng = env.rng();
  for (unsigned round = 0; round < 6; ++round) {
    const Compiled compiled = compile_kind(ka::gen::Kind::acl_like, 32, rng(), round % 2);
    const ka::Program program = program_of(compiled.rules, {7, 8, 9});
    std::vector<Frame> frames = edge_frames(compiled.rules, rng, 300);
    check_program(env, compiled.built, program, frames);
    env.send(frames);
    random_flow_control(env);

    // Rows posted at once; reset between words of a row or with one pending
    for (const ka::build::RuleWrite &write : compiled.built.rules) {
      const auto words = ka::rule_words(write.rule);
      env.post(true, KA_REG_RULE_SLOT, write.slot);
      for (unsigned w = 0; w < KA_RULE_WORDS; ++w) env.post(true, uint16_t(KA_REG_RULE_WORD(w)), words[w]);
    }
    env.step(20 + rng() % (30 * compiled.built.rules.size()));
    env.reset(2 + unsigned(rng() % 6));
    env.step(2);
    env.expect((env.read(KA_REG_STATUS) & KA_STATUS_PROGRAMMED) == 0, "PROGRAMMED set after reset");

    // Traffic before the recovery takes the reset program, then the driver's
    // recovery writes every row again and commits
    env.send(frames);
    env.step(200);
    env.load(compiled.built, program);
    env.send(frames);
    env.drain();
    full_flow(env);
  }
  env.check_counters();
}

// RESET IN MID-TRAFFIC
KA_TEST(updates, acl_reset_traffic) {
  std::mt19937_64 &rng = env.rng();
  const Compiled compiled = compile_kind(ka::gen::Kind::firewall_like, 40, rng(), 0);
  const ka::Program program = program_of(compiled.rules, {1, 2, 3});
  std::vector<Frame> frames = edge_frames(compiled.rules, rng, 600);
  check_program(env, compiled.built, program, frames);
  for (unsigned round = 0; round < 16; ++round) {
    env.load(compiled.built, program);
    random_flow_control(env);
    env.send(frames);
    env.step(100 + rng() % 3000);
    env.reset(1 + unsigned(rng() % 5));
    env.step(rng() % 3);
  }
  env.load(compiled.built, program);
  run(env, frames);
  full_flow(env);
  env.check_counters();
}

// BACKPRESSURE: m_avd held stops the input only between frames
KA_TEST(updates, acl_backpressure) {
  std::mt19937_64 &rng = env.rng();
  const Compiled compiled = compile_kind(ka::gen::Kind::nested_prefixes, 40, rng(), 0);
  const ka::Program program = program_of(compiled.rules, {1, 2, 3});
  std::vector<Frame> frames = edge_frames(compiled.rules, rng, 1500);
  for (const Frame &frame : parser_frames(rng)) frames.push_back(frame);
  shuffle(frames, rng);
  check_program(env, compiled.built, program, frames);
  env.load(compiled.built, program);

  // Long m_avd stalls with m_pkt ready: no stall inside a frame
  env.ready_avd(Ready::stalls(50, 1500));
  env.clear_figures();
  run(env, frames, 4000000);
  env.expect(env.figures().mid_frame_stalls == 0, "%llu input stalls inside frames with m_pkt ready",
             (unsigned long long)env.figures().mid_frame_stalls);
  // Both outputs random
  env.ready_avd(Ready::random(0.3));
  env.ready_pkt(Ready::random(0.4));
  run(env, frames, 4000000);
  full_flow(env);
  env.check_counters();
}

}  // namespace ka_tb
