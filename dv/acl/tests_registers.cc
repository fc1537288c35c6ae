#include "ka_util.h"
#include "kt_acl_regs.h"

namespace ka_tb {

namespace {

struct ResetValue {
  uint16_t addr;
  uint32_t value;
  const char *name;
};

const ResetValue kResetValues[] = {
    {KA_REG_ID, KA_ID_VALUE, "ID"},
    {KA_REG_CTRL, 0, "CTRL"},
    {KA_REG_STATUS, 0, "STATUS"},
    {KA_REG_COMMIT, 0, "COMMIT"},
    {KA_REG_QUOTA, 0, "QUOTA"},
    {KA_REG_MISS_ACTION, 0, "MISS_ACTION"},
    {KA_REG_NON_IP_ACTION, 0, "NON_IP_ACTION"},
    {KA_REG_UNPARSED_ACTION, 0, "UNPARSED_ACTION"},
    {KA_REG_ROOT_LO(0), 0, "ROOT0_LO"},
    {KA_REG_ROOT_HI(0), KA_ROOT_HI_RESET, "ROOT0_HI"},
    {KA_REG_ROOT_LO(1), 0, "ROOT1_LO"},
    {KA_REG_ROOT_HI(1), KA_ROOT_HI_RESET, "ROOT1_HI"},
    {KA_REG_NODE_INDEX, KA_NODE_INDEX_RESET, "NODE_INDEX"},
    {KA_REG_NODE_LO, 0, "NODE_LO"},
    {KA_REG_NODE_HI, 0, "NODE_HI"},
    {KA_REG_RULE_SLOT, 0, "RULE_SLOT"},
};

void check_reset_values(Env &env) {
  for (const ResetValue &entry : kResetValues) {
    const unsigned handle = env.post(false, entry.addr);
    env.wait_until([&] { return env.posted_done(handle); }, 400, "a register read");
    const ApbResult result = env.posted(handle);
    env.expect(!result.slverr && result.data == entry.value, "%s reads 0x%08x (PSLVERR %d) after reset, want 0x%08x",
               entry.name, result.data, result.slverr, entry.value);
  }
  for (unsigned w = 0; w < KA_RULE_WORDS; ++w)
    env.expect(env.read(uint16_t(KA_REG_RULE_WORD(w))) == 0, "RULE_WORD[%u] not 0 after reset", w);
  for (unsigned n = 0; n < KA_COUNTERS; ++n)
    env.expect(env.read_counter(n) == 0 || n == KA_CNT_IN_STALLS, "counter %u not 0 after reset", n);
}

// One rule that permits every IPv4 key, committed
void load_permit_ipv4(Env &env) {
  ka::Rule permit;
  permit.action = 7;
  permit.rule_id = 99;
  permit.versions = ka::kVersionIpv4;
  const ka::Program program = program_of({permit}, {1, 2, 3});
  env.load(ka::build::root_leaf(program.rules, 5), program);
}

void expect_slverr(Env &env, bool write, uint16_t addr, uint32_t data, uint8_t strb, const char *what) {
  const unsigned handle = env.post(write, addr, data, strb);
  env.wait_until([&] { return env.posted_done(handle); }, 400, what);
  env.expect(env.posted(handle).slverr, "%s: no PSLVERR", what);
}

}  // namespace

// RESET VALUES AND READ-BACK
KA_TEST(registers, acl_reset_values) {
  check_reset_values(env);

  // Shadows, staging registers and CTRL read back the value written
  struct Word {
    uint16_t addr;
    uint32_t value;
  };
  const Word words[] = {{KA_REG_CTRL, 1},
                        {KA_REG_QUOTA, KA_QUOTA_WORD(1, 2)},
                        {KA_REG_MISS_ACTION, 0xA5},
                        {KA_REG_NON_IP_ACTION, 0x5A},
                        {KA_REG_UNPARSED_ACTION, 0xFF},
                        {KA_REG_ROOT_LO(0), 0x12345678},
                        {KA_REG_ROOT_LO(1), 0x9ABCDEF0},
                        {KA_REG_NODE_INDEX, KA_NODE_INDEX_WORD(7, 2047)},
                        {KA_REG_NODE_LO, 0xDEADBEEF},
                        {KA_REG_RULE_SLOT, 2047}};
  for (const Word &word : words) {
    env.expect(!env.write(word.addr, word.value), "write 0x%03x got PSLVERR", word.addr);
    const uint32_t back = env.read(word.addr);
    env.expect(back == word.value, "0x%03x reads 0x%08x after writing 0x%08x", word.addr, back, word.value);
  }
  for (unsigned w = 0; w + 1 < KA_RULE_WORDS; ++w) {
    const uint32_t value = uint32_t(env.rng()());
    env.expect(!env.write(uint16_t(KA_REG_RULE_WORD(w)), value), "RULE_WORD[%u] write got PSLVERR", w);
    env.expect(env.read(uint16_t(KA_REG_RULE_WORD(w))) == value, "RULE_WORD[%u] read-back", w);
  }
  // The shadows change nothing until a commit
  const uint32_t status = env.read(KA_REG_STATUS);
  env.expect((status & (KA_STATUS_PROGRAMMED | KA_STATUS_GENERATION_MASK)) == 0,
             "STATUS 0x%08x after shadow writes without a commit", status);
}

// ERRORS
KA_TEST(registers, acl_apb_errors) {
  // Outside the map and not word aligned
  for (uint16_t addr : {uint16_t(KA_MAP_END), uint16_t(0x200), uint16_t(0xFFC), uint16_t(0x002), uint16_t(0x101)}) {
    expect_slverr(env, false, addr, 0, 0, "read outside the map or unaligned");
    expect_slverr(env, true, addr, 0, 0xF, "write outside the map or unaligned");
  }
  // Read-only registers and partial strobes
  expect_slverr(env, true, KA_REG_ID, 0, 0xF, "write to ID");
  expect_slverr(env, true, KA_REG_STATUS, 0, 0xF, "write to STATUS");
  expect_slverr(env, true, KA_REG_MISS_ACTION, 0x11, 0x1, "write with strobes 0001");
  expect_slverr(env, true, KA_REG_CTRL, 1, 0x7, "write with strobes 0111");
  env.expect(env.read(KA_REG_MISS_ACTION) == 0 && env.read(KA_REG_CTRL) == 0, "a refused write changed a register");

  // QUOTA above 3
  expect_slverr(env, true, KA_REG_QUOTA, KA_QUOTA_WORD(2, 2), 0xF, "QUOTA 2 + 2");
  expect_slverr(env, true, KA_REG_QUOTA, KA_QUOTA_WORD(3, 1), 0xF, "QUOTA 3 + 1");
  env.expect(!env.write(KA_REG_QUOTA, KA_QUOTA_WORD(0, 3)), "QUOTA 0 + 3 refused");
  env.expect(env.read(KA_REG_QUOTA) == KA_QUOTA_WORD(0, 3), "QUOTA after a refused write");

  // NODE_INDEX and RULE_SLOT ranges
  expect_slverr(env, true, KA_REG_NODE_INDEX, KA_NODE_INDEX_WORD(0, 5), 0xF, "NODE_INDEX level 0");
  expect_slverr(env, true, KA_REG_NODE_INDEX, KA_NODE_INDEX_WORD(1, 2048), 0xF, "NODE_INDEX index 2048");
  expect_slverr(env, true, KA_REG_RULE_SLOT, 2048, 0xF, "RULE_SLOT 2048");
  env.expect(env.read(KA_REG_NODE_INDEX) == KA_NODE_INDEX_RESET, "NODE_INDEX after refused writes");
  env.expect(env.read(KA_REG_RULE_SLOT) == 0, "RULE_SLOT after a refused write");

  // Illegal internal nodes at NODE_HI, and at level 7
  struct Bad {
    unsigned chunk, shift, width, base, level;
    const char *what;
  };
  const Bad bad[] = {{19, 0, 4, 0, 1, "chunk 19"},          {0, 0, 0, 0, 1, "width 0"},
                     {0, 0, 12, 0, 1, "width 12"},          {0, 6, 11, 0, 1, "shift 6 + width 11"},
                     {0, 13, 4, 0, 2, "shift 13 + width 4"}, {3, 0, 4, 8, 1, "base 8 with width 4"},
                     {3, 0, 1, 1, 1, "base 1 with width 1"}, {3, 0, 1, 0, 7, "internal node at level 7"}};
  for (const Bad &node : bad) {
    const uint64_t word = ka_node_inner(node.chunk, node.shift, node.width, node.base);
    env.expect(!env.write(KA_REG_NODE_INDEX, KA_NODE_INDEX_WORD(node.level, 4)), "NODE_INDEX write");
    env.expect(!env.write(KA_REG_NODE_LO, KA_NODE_LO(word)), "NODE_LO write");
    expect_slverr(env, true, KA_REG_NODE_HI, KA_NODE_HI(word), 0xF, node.what);
    env.expect((env.read(KA_REG_STATUS) & KA_STATUS_NODE_PENDING) == 0, "%s left a node row pending", node.what);
  }
  // The same at the roots, whose children are in level 1
  for (unsigned tree = 0; tree < 2; ++tree) {
    const uint64_t word = ka_node_inner(5, 8, 4, 8);
    env.expect(!env.write(uint16_t(KA_REG_ROOT_LO(tree)), KA_NODE_LO(word)), "ROOT_LO write");
    expect_slverr(env, true, uint16_t(KA_REG_ROOT_HI(tree)), KA_NODE_HI(word), 0xF, "root with base 8, width 4");
    env.expect(env.read(uint16_t(KA_REG_ROOT_HI(tree))) == KA_ROOT_HI_RESET, "ROOT_HI after a refused write");
  }

  // Prefix lengths above 128
  for (unsigned which = 0; which < 2; ++which) {
    ka::Rule rule;
    (which ? rule.destination_length : rule.source_length) = 129;
    const auto words = ka::rule_words(rule);
    env.expect(!env.write(KA_REG_RULE_SLOT, 9), "RULE_SLOT write");
    for (unsigned w = 0; w + 1 < KA_RULE_WORDS; ++w) env.write(uint16_t(KA_REG_RULE_WORD(w)), words[w]);
    expect_slverr(env, true, uint16_t(KA_REG_RULE_WORD(KA_RULE_WORDS - 1)), words[KA_RULE_WORDS - 1], 0xF,
                  which ? "DLEN 129" : "SLEN 129");
    env.expect((env.read(KA_REG_STATUS) & KA_STATUS_RULE_PENDING) == 0, "a refused rule row left a row pending");
  }

  // Traffic still takes the reset program
  std::mt19937_64 &rng = env.rng();
  run(env, small_frames(rng, 40));
  env.check_counters();
}

// THE FIRST CYCLE AFTER RESET
KA_TEST(registers, acl_apb_after_reset) {
  for (unsigned round = 0; round < 4; ++round) {
    // A write of CTRL and a read of each register posted so that the first
    // setup phase falls in the first cycle after rst_ni rises
    env.assert_reset();
    env.step(3 + round);
    env.release_reset();
    const uint64_t release = env.cycle();
    const bool write_first = round % 2;
    const unsigned first =
        write_first ? env.post(true, KA_REG_MISS_ACTION, 0x3C) : env.post(false, KA_REG_ROOT_HI(round / 2));
    const unsigned second = env.post(false, KA_REG_MISS_ACTION);
    env.wait_until([&] { return env.posted_done(second); }, 400, "the accesses after reset");
    const ApbResult result = env.posted(first);
    env.expect(result.start == release, "first access started in cycle %llu, reset released in %llu",
               (unsigned long long)result.start, (unsigned long long)release);
    env.expect(result.cycle >= release + 2, "first access completed %llu cycles after reset, before the internal "
               "reset's release", (unsigned long long)(result.cycle - release));
    env.expect(!result.slverr, "first access after reset got PSLVERR");
    if (!write_first) env.expect(result.data == KA_ROOT_HI_RESET, "ROOT_HI reads 0x%08x in the first access", result.data);
    const uint32_t miss = env.posted(second).data;
    env.expect(miss == (write_first ? 0x3Cu : 0u), "MISS_ACTION reads 0x%02x after the first access", miss);
  }
  env.reset();
  env.step(2);
  check_reset_values(env);
}

// COUNTERS: latched high word, writes, and counts against the verdicts seen
KA_TEST(registers, acl_counters) {
  std::mt19937_64 &rng = env.rng();
  std::vector<Frame> frames = parser_frames(rng);
  const std::vector<Frame> more = small_frames(rng, 100);
  frames.insert(frames.end(), more.begin(), more.end());
  load_permit_ipv4(env);
  random_flow_control(env);
  run(env, frames);
  full_flow(env);
  env.check_counters();

  // Presets high word first, and a low-word read loads the shared latch
  for (unsigned n = 0; n < KA_COUNTERS; ++n) {
    if (n == KA_CNT_IN_STALLS) continue;
    env.expect(!env.write(uint16_t(KA_REG_COUNTER_HI(n)), 0x00000001u + n), "counter %u high write", n);
    env.expect(!env.write(uint16_t(KA_REG_COUNTER_LO(n)), 0xFFFFFFF0u), "counter %u low write", n);
  }
  const uint32_t low = env.read(uint16_t(KA_REG_COUNTER_LO(KA_CNT_HITS)));
  const uint32_t other = env.read(uint16_t(KA_REG_COUNTER_LO(KA_CNT_COMMITS)));
  const uint32_t high = env.read(uint16_t(KA_REG_COUNTER_HI(KA_CNT_HITS)));
  env.expect(low == 0xFFFFFFF0u && other == 0xFFFFFFF0u, "counter low words read 0x%08x and 0x%08x", low, other);
  env.expect(high == 0x00000001u + KA_CNT_COMMITS, "high word 0x%08x is not that of the last low word read", high);

  // 32 verdicts carry HITS and VERDICTS across bit 32
  run(env, small_frames(rng, 32));
  const uint64_t verdicts = env.read_counter(KA_CNT_VERDICTS);
  env.expect(verdicts == (uint64_t(2) << 32) + 0x10, "VERDICTS 0x%llx after the carry", (unsigned long long)verdicts);

  // A high word alone changes no count, and a low word alone takes the latch
  env.expect(!env.write(uint16_t(KA_REG_COUNTER_HI(KA_CNT_NON_IP)), 0x55u), "NON_IP high write");
  const uint64_t non_ip = env.read_counter(KA_CNT_NON_IP);
  env.expect(non_ip >> 32 == 0x00000001u + KA_CNT_NON_IP, "NON_IP 0x%llx after a high-word write alone",
             (unsigned long long)non_ip);
  const uint64_t hits = env.read_counter(KA_CNT_HITS);
  env.expect(!env.write(uint16_t(KA_REG_COUNTER_LO(KA_CNT_MISSES)), 0x7u), "MISSES low write");
  const uint64_t misses = env.read_counter(KA_CNT_MISSES);
  env.expect(misses == ((hits >> 32 << 32) | 0x7u), "MISSES 0x%llx after a low-word write alone, HITS 0x%llx",
             (unsigned long long)misses, (unsigned long long)hits);
}

// BEFORE THE FIRST COMMIT
KA_TEST(registers, acl_unprogrammed) {
  std::mt19937_64 &rng = env.rng();
  std::vector<Frame> frames = parser_frames(rng);
  const std::vector<Frame> more = small_frames(rng, 40);
  frames.insert(frames.end(), more.begin(), more.end());

  // Reset program: MISS 0, every verdict UNPROGRAMMED with generation 0
  run(env, frames);
  env.expect((env.read(KA_REG_STATUS) & KA_STATUS_PROGRAMMED) == 0, "PROGRAMMED set before any commit");

  // Shadows written, not committed: still the reset program
  ka::Rule rule;
  rule.action = 0x77;
  rule.rule_id = 3;
  env.write_rule(0, rule);
  ka::Node leaf;
  leaf.count = 1;
  leaf.slots = {0, 0, 0};
  env.write_root(0, leaf);
  env.write_quota(3, 0);
  env.write_defaults({0x11, 0x22, 0x33});
  random_flow_control(env);
  run(env, frames);

  // First commit: flag clears, generation 1
  const ka::Program program = program_of({rule}, {0x11, 0x22, 0x33});
  env.commit(program);
  const uint32_t status = env.read(KA_REG_STATUS);
  env.expect((status & KA_STATUS_PROGRAMMED) && KA_FIELD_GET(status, KA_STATUS_GENERATION) == 1,
             "STATUS 0x%08x after the first commit", status);
  run(env, frames);

  // Reset: unprogrammed again, generation 0, though the rows stay in memory
  full_flow(env);
  env.reset();
  env.step(4);
  env.expect(env.read(KA_REG_STATUS) == 0, "STATUS not 0 after reset");
  run(env, frames);
  env.check_counters();
}

namespace {

// PWDATA 0x12345678 in the setup phase and 0x9ABCDEF0 in the access phase,
// PSTRB 0 in both. A read must complete in its first access cycle.
uint32_t read_data_free(Env &env, uint16_t addr, const char *name) {
  const unsigned handle = env.post_read(addr, 0x12345678u, 0x9ABCDEF0u);
  env.wait_until([&] { return env.posted_done(handle); }, 400, name);
  const ApbResult result = env.posted(handle);
  env.expect(result.done && result.cycle == result.start + 1, "%s read took %llu cycles, want 2", name,
             (unsigned long long)(result.cycle - result.start + 1));
  env.expect(!result.slverr, "%s read got PSLVERR", name);
  return result.data;
}

}  // namespace

// READS WITH PWDATA CHANGING BETWEEN PHASES
KA_TEST(registers, acl_apb_read_data_free) {
  std::mt19937_64 &rng = env.rng();

  // CTRL after an ordinary write
  env.set_port_mode(true);
  const uint32_t ctrl = read_data_free(env, KA_REG_CTRL, "CTRL");
  env.expect(ctrl == KA_CTRL_PORT_MODE_MASK, "CTRL reads 0x%08x, written 0x%08x", ctrl, KA_CTRL_PORT_MODE_MASK);
  const uint32_t again = env.read(KA_REG_CTRL);
  env.expect(again == KA_CTRL_PORT_MODE_MASK, "CTRL reads 0x%08x after a read with PWDATA 0x9ABCDEF0", again);

  // STATUS after the first commit, with no traffic and no row pending
  load_permit_ipv4(env);
  const ka::Generations &model = env.generations();
  const uint32_t want_status =
      (model.programmed() ? KA_STATUS_PROGRAMMED : 0u) | uint32_t(model.current()) << KA_STATUS_GENERATION_SHIFT;
  const uint32_t status = read_data_free(env, KA_REG_STATUS, "STATUS");
  env.expect(status == want_status, "STATUS reads 0x%08x, model 0x%08x", status, want_status);

  // VERDICTS low word, then the latch
  run(env, small_frames(rng, 40));
  const uint64_t verdicts = env.verdicts_seen();
  const uint32_t low = read_data_free(env, uint16_t(KA_REG_COUNTER_LO(KA_CNT_VERDICTS)), "VERDICTS low word");
  const uint32_t high = read_data_free(env, uint16_t(KA_REG_COUNTER_HI(KA_CNT_VERDICTS)), "VERDICTS high word");
  env.expect((uint64_t(high) << 32 | low) == verdicts, "VERDICTS reads 0x%08x_%08x, model %llu", high, low,
             (unsigned long long)verdicts);
  env.check_counters();

  // The same with a high word other than 0: a preset of 0x1_FFFFFFF0 and 32
  // verdicts carry the count across bit 32
  const uint64_t preset = 0x1FFFFFFF0ull;
  env.expect(!env.write(uint16_t(KA_REG_COUNTER_HI(KA_CNT_VERDICTS)), uint32_t(preset >> 32)), "VERDICTS high write");
  env.expect(!env.write(uint16_t(KA_REG_COUNTER_LO(KA_CNT_VERDICTS)), uint32_t(preset)), "VERDICTS low write");
  const uint64_t before = env.verdicts_seen();
  run(env, small_frames(rng, 32));
  const uint64_t carried = preset + (env.verdicts_seen() - before);
  const uint32_t carried_low = read_data_free(env, uint16_t(KA_REG_COUNTER_LO(KA_CNT_VERDICTS)), "VERDICTS low word");
  const uint32_t carried_high = read_data_free(env, uint16_t(KA_REG_COUNTER_HI(KA_CNT_VERDICTS)), "VERDICTS high word");
  env.expect((uint64_t(carried_high) << 32 | carried_low) == carried, "VERDICTS reads 0x%08x_%08x after the preset, "
             "want 0x%llx", carried_high, carried_low, (unsigned long long)carried);
}

}  // namespace ka_tb

namespace ka_tb {

// COUNTER READS IN TRAFFIC: each within the events of its last cycles
KA_TEST(registers, acl_counters_in_traffic) {
  std::mt19937_64 &rng = env.rng();
  const Compiled compiled = compile_kind(ka::gen::Kind::acl_like, 32, rng(), 0);
  const ka::Program program = program_of(compiled.rules, {1, 2, 3});
  std::vector<Frame> frames = edge_frames(compiled.rules, rng, 2000);
  for (const Frame &frame : parser_frames(rng)) frames.push_back(frame);
  shuffle(frames, rng);
  check_program(env, compiled.built, program, frames);
  env.load(compiled.built, program);
  env.ready_avd(Ready::random(0.8));
  env.ready_pkt(Ready::random(0.9));
  env.send(frames);
  while (!env.source().idle()) {
    // Low words back to back, and now and then a commit to count
    if (env.apb_idle()) {
      const unsigned counter = unsigned(rng() % KA_COUNTERS);
      if (rng() % 50 == 0)
        env.post_commit(program);
      else
        env.post(false, uint16_t(KA_REG_COUNTER_LO(counter)));
    }
    env.step();
  }
  env.drain();
  full_flow(env);
  env.check_counters();
}

}  // namespace ka_tb
