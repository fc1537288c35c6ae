#include <algorithm>
#include <cmath>
#include <map>

#include "tb_util.h"

namespace tb {

namespace {

constexpr uint32_t kNodeMask = 0x800FFFFFu;  // leaf, feature select and threshold

// Read-back of a written node word: level-7 nodes keep only class and action
uint32_t readback(unsigned index, uint32_t written) {
  return index >= 127 ? (0x80000000u | (written & 0x3Fu)) : (written & kNodeMask);
}

unsigned active_bank(Env &env) { return (env.status() & kActiveBank) ? 1 : 0; }

void expect_bank(Env &env, size_t first, size_t count, unsigned bank, const char *what) {
  for (size_t i = first; i < first + count && i < env.verdict_log().size(); ++i) {
    const kt::Verdict &v = env.verdict_log()[i];
    env.expect(v.bank == bank && !v.no_program, "%s: verdict %zu has bank %u (no program %d), expected bank %u",
               what, i, v.bank, v.no_program, bank);
  }
}

// Two-beat frames of one flow, for cycle-exact placement
std::vector<Frame> short_frames(Env &env, size_t count) { return slice(env.pcap("line_rate_one_flow"), 0, count); }

}  // namespace

TB_TEST(tree, tree_random_full) {
  env.set_watchdog(600000);
  start(env, kt::kCtrlReset | 1u);
  const std::vector<Frame> frames = env.pcap("tree_traffic");
  env.set_pacing(Pacing::random_gaps, 1.0);
  unsigned previous_bank = 2;
  for (unsigned round = 0; round < 3; ++round) {
    env.load_program(random_full_tree(env.rng()));
    const unsigned bank = active_bank(env);
    env.expect(bank != previous_bank, "commit %u did not switch the active bank", round);
    previous_bank = bank;
    const size_t first = run(env, slice(frames, 500 * round, 500));
    expect_bank(env, first, 500, bank, "random full tree");
  }

  // Classes and actions spread over the leaves
  std::map<unsigned, unsigned> classes;
  for (const kt::Verdict &v : env.verdict_log()) ++classes[v.cls];
  env.expect(classes.size() >= 4, "only %zu classes reached by random full trees", classes.size());
}

TB_TEST(tree, tree_shallow) {
  env.set_watchdog(600000);
  start(env);
  const std::vector<Frame> frames = env.pcap("tree_traffic");
  env.set_pacing(Pacing::back_to_back);
  for (unsigned depth = 0; depth <= 4; ++depth) {
    env.load_program(random_shallow_tree(env.rng(), depth, depth ? 0.3 : 0.0));
    const unsigned bank = active_bank(env);
    const size_t first = run(env, slice(frames, 250 * depth, 250));
    expect_bank(env, first, 250, bank, "shallow tree");
  }
}

// Leaves on levels 5 and 6, below the depths of tree_shallow
TB_TEST(tree, tree_deep_leaves) {
  env.set_watchdog(600000);
  start(env);
  const std::vector<Frame> frames = env.pcap("tree_traffic");
  env.set_pacing(Pacing::back_to_back);
  for (unsigned depth = 5; depth <= 6; ++depth) {
    env.load_program(random_shallow_tree(env.rng(), depth, 0.0));
    const unsigned bank = active_bank(env);
    const size_t first = run(env, slice(frames, 250 * (depth - 5), 250));
    expect_bank(env, first, 250, bank, "deep tree");
  }
}

TB_TEST(tree, tree_features) {
  env.set_watchdog(2000000);
  start(env, kt::kCtrlReset | 1u);
  if (env.write(kEntThr, 0x9000)) env.error("ENT_THR write got PSLVERR");

  // Clean traffic and every parser corner, so each feature meets its odd values
  std::vector<Frame> frames = env.pcap("tree_traffic");
  for (const char *trace : {"parser_truncated", "parser_late_keep", "parser_ip_version", "parser_non_ip",
                            "parser_short_window", "parser_icmp", "parser_ipv6", "parser_fragment",
                            "parser_ipv6_jumbo_len", "parser_vlan"}) {
    const std::vector<Frame> more = env.pcap(trace);
    frames.insert(frames.end(), more.begin(), more.end());
  }
  std::shuffle(frames.begin(), frames.end(), env.rng());
  env.set_pacing(Pacing::random_gaps, 0.5);

  // Each feature in both banks, with IPv4 and with IPv6 keys
  size_t next = 0;
  for (unsigned fsel = 0; fsel < 16; ++fsel) {
    for (unsigned round = 0; round < 2; ++round) {
      if (env.write(kCtrl, ctrl_value(1, round == 1, fsel % 3, 4 + fsel % 5, 8 + fsel % 5)))
        env.error("CTRL write got PSLVERR");
      std::array<uint16_t, 7> thresholds{};
      for (uint16_t &threshold : thresholds) threshold = random_threshold(env.rng(), fsel);
      env.load_program(binning_tree(fsel, thresholds));
      std::vector<Frame> batch;
      for (unsigned i = 0; i < 150; ++i) batch.push_back(frames[next++ % frames.size()]);
      run(env, batch);
    }
  }
}

TB_TEST(tree, tree_commit_back_to_back) {
  env.set_watchdog(200000);
  start(env);
  const std::vector<Frame> frames = short_frames(env, 3);
  env.load_program(constant_tree(3, 1));
  env.program(constant_tree(9, 2));
  env.set_pacing(Pacing::back_to_back);

  // offset: cycle of the commit's access phase relative to the first packet's first beat
  const int offsets[] = {1, 2, 0};
  unsigned old_class = 3;
  for (int offset : offsets) {
    env.drain();
    const unsigned new_class = old_class == 3 ? 9 : 3;
    const uint64_t begin = env.cycle();
    env.hold_until(begin + 4);
    env.send(frames);
    env.step(uint64_t(3 + offset));
    const unsigned handle = env.apb_post(true, kCmd, kCmdCommit);
    env.drain();
    const Env::ApbResult commit = env.apb_result(handle);
    const std::vector<uint64_t> &accepts = env.accept_log();
    const size_t first = accepts.size() - 3;
    env.expect(!commit.slverr, "commit got PSLVERR");
    env.expect(accepts[first] == begin + 4 && accepts[first + 1] == begin + 6 && accepts[first + 2] == begin + 8,
               "frames were not accepted back to back at the planned cycles");
    env.expect(commit.cycle == accepts[first] + uint64_t(offset), "commit completed at cycle %llu, planned %llu",
               (unsigned long long)commit.cycle, (unsigned long long)(accepts[first] + uint64_t(offset)));
    for (size_t i = 0; i < 3; ++i) {
      // A first beat in the commit's cycle still uses the old bank
      const bool after = accepts[first + i] > commit.cycle;
      const kt::Verdict &v = env.verdict_log()[first + i];
      env.expect(v.cls == (after ? new_class : old_class), "offset %d, packet %zu: class %u, expected %u", offset, i,
                 v.cls, after ? new_class : old_class);
    }
    old_class = new_class;
  }
}

TB_TEST(tree, tree_busy_pslverr) {
  env.set_watchdog(200000);
  start(env);
  env.load_program(constant_tree(1, 0));
  const unsigned bank_a = active_bank(env);
  env.program(constant_tree(2, 0));

  // A long packet held by m_pkt stays in flight with bank A
  Frame long_frame;
  for (const Frame &frame : env.pcap("parser_late_keep"))
    if (frame.label == "long_clean") long_frame = frame;
  env.ready_pkt(Ready::never());
  env.send(long_frame);
  env.wait_until([&] { return env.packets_accepted() == 1; }, 5000, "the first beat");
  env.step(10);

  env.expect(!env.commit(), "commit to an idle shadow bank must succeed");
  env.expect(active_bank(env) != bank_a, "commit did not switch banks");
  env.expect(env.status() & kShadowBusy, "STATUS.SHADOW_BUSY must be set while bank %u has a packet in flight", bank_a);
  const uint32_t inflight = env.read(kInflight);
  env.expect(((inflight >> (8 * bank_a)) & 0xFF) == 1, "INFLIGHT 0x%08x, expected one packet in bank %u", inflight,
             bank_a);
  env.expect(env.write(kNode + 4 * 7, leaf_word(7, 1)), "node write to a busy shadow bank must get PSLVERR");
  env.expect(env.commit(), "commit with a busy shadow bank must get PSLVERR");
  const uint32_t node = env.read(kNode + 4 * 7);
  env.expect((node & kNodeMask) == leaf_word(1, 0), "node 7 reads 0x%08x after a refused write", node);

  env.ready_pkt(Ready::always());
  env.drain();
  env.expect(env.verdict_log().size() == 1 && env.verdict_log()[0].cls == 1 && env.verdict_log()[0].bank == bank_a,
             "the held packet must be classified by bank %u", bank_a);
  env.expect(!env.write(kNode + 4 * 7, leaf_word(7, 1)), "node write after the packet left must succeed");
  env.expect(!(env.status() & kShadowBusy), "STATUS.SHADOW_BUSY must clear");
  env.expect(!env.commit(), "commit after the packet left must succeed");
}

TB_TEST(tree, tree_readback) {
  env.set_watchdog(200000);
  Program first{};
  for (uint32_t &word : first) word = uint32_t(env.rng()());
  for (unsigned i = 0; i < kt::kNodes; ++i)
    env.expect(!env.write(uint16_t(kNode + 4 * i), first[i]), "node %u write got PSLVERR", i);
  for (unsigned i = 0; i < kt::kNodes; ++i) {
    const uint32_t word = env.read(uint16_t(kNode + 4 * i));
    env.expect(word == readback(i, first[i]), "node %u reads 0x%08x, wrote 0x%08x", i, word, first[i]);
  }
  env.wait_sweep();
  env.expect(!env.commit(), "commit got PSLVERR");

  // After a second commit the shadow bank holds the first program again
  Program second = random_full_tree(env.rng());
  env.program(second);
  for (unsigned i = 0; i < kt::kNodes; ++i) {
    const uint32_t word = env.read(uint16_t(kNode + 4 * i));
    env.expect(word == readback(i, second[i]), "node %u reads 0x%08x, wrote 0x%08x", i, word, second[i]);
  }
  env.expect(!env.commit(), "commit got PSLVERR");
  for (unsigned i = 0; i < kt::kNodes; ++i) {
    const uint32_t word = env.read(uint16_t(kNode + 4 * i));
    env.expect(word == readback(i, first[i]), "node %u of the old bank reads 0x%08x, expected 0x%08x", i,
               word, readback(i, first[i]));
  }
  const uint32_t status = env.status();
  env.expect((status & (kBank0Valid | kBank1Valid)) == (kBank0Valid | kBank1Valid),
             "STATUS 0x%08x: both banks must be valid after two commits", status);
}

TB_TEST(tree, tree_no_program) {
  env.set_watchdog(200000);
  start(env);
  const std::vector<Frame> frames = slice(env.pcap("tree_traffic"), 0, 40);
  const uint32_t status = env.status();
  env.expect(!(status & (kBank0Valid | kBank1Valid)), "STATUS 0x%08x: no bank may be valid after reset", status);
  size_t first = run(env, frames);
  for (size_t i = first; i < env.verdict_log().size(); ++i) {
    const kt::Verdict &v = env.verdict_log()[i];
    env.expect(v.no_program && v.cls == 0 && v.action == 0, "verdict %zu: no-program expected", i);
  }

  env.load_program(constant_tree(6, 3));
  first = run(env, frames);
  for (size_t i = first; i < env.verdict_log().size(); ++i) {
    const kt::Verdict &v = env.verdict_log()[i];
    env.expect(!v.no_program && v.cls == 6 && v.action == 3, "verdict %zu: class 6 action 3 expected", i);
  }

  // Reset clears the valid bits but keeps the node words
  env.reset(4);
  env.wait_sweep();
  env.expect(!(env.status() & (kBank0Valid | kBank1Valid)), "no bank may be valid after the second reset");
  first = run(env, frames);
  for (size_t i = first; i < env.verdict_log().size(); ++i) {
    const kt::Verdict &v = env.verdict_log()[i];
    env.expect(v.no_program && v.cls == 0 && v.action == 0, "verdict %zu after reset: no-program expected", i);
  }
}

TB_TEST(tree, tree_commit_backpressure) {
  env.set_watchdog(300000);
  start(env);
  env.load_program(constant_tree(4, 1));
  env.program(constant_tree(5, 2));
  const std::vector<Frame> frames = short_frames(env, 80);

  env.ready_vrd(Ready::never());
  env.set_pacing(Pacing::back_to_back);
  env.send(frames);
  uint64_t low = 0;
  env.wait_until([&] { return (low = env.tready() ? 0 : low + 1) > 200; }, 20000, "the input to stall");
  const uint64_t held = env.packets_accepted();

  const Env::ApbResult commit = env.write_full(kCmd, kCmdCommit);
  env.expect(!commit.slverr, "commit while m_vrd is held must succeed: the shadow bank is idle");
  env.expect(env.commit(), "a second commit must get PSLVERR while the old bank has %llu packets held",
             (unsigned long long)held);

  env.ready_vrd(Ready::always());
  env.drain();
  const std::vector<uint64_t> &accepts = env.accept_log();
  for (size_t i = 0; i < env.verdict_log().size(); ++i) {
    const unsigned want = accepts[i] > commit.cycle ? 5 : 4;
    env.expect(env.verdict_log()[i].cls == want, "packet %zu: class %u, expected %u", i, env.verdict_log()[i].cls,
               want);
  }
  env.expect(env.verdict_log().size() == frames.size(), "%zu verdicts for %zu frames", env.verdict_log().size(),
             frames.size());
}

TB_TEST(tree, tree_variance_order) {
  env.set_watchdog(300000);
  start(env, ctrl_value(0, 0, 0, 8, 12));

  // Bins of the length variance split at 1, 4, 16, ... 4096
  std::array<uint16_t, 7> thresholds{};
  for (unsigned i = 0; i < 7; ++i) thresholds[i] = uint16_t((2 * i + 32) << 10);
  env.load_program(binning_tree(kFeatLenVar, thresholds));
  const std::vector<Frame> frames = env.pcap("variance_flows");
  const size_t first = run(env, frames);

  // Population variance per flow in double precision, against the bin reached
  std::map<std::vector<uint8_t>, std::vector<double>> lengths;
  for (size_t i = 0; i < frames.size(); ++i) {
    const std::vector<uint8_t> key(frames[i].bytes.begin() + 26, frames[i].bytes.begin() + 38);
    std::vector<double> &seen = lengths[key];
    seen.push_back(double(ipv4_length(frames[i])));
    double mean = 0;
    for (double x : seen) mean += x;
    mean /= double(seen.size());
    double variance = 0;
    for (double x : seen) variance += (x - mean) * (x - mean);
    variance /= double(seen.size());

    unsigned bin = 0;
    bool near = false;
    for (unsigned t = 0; t < 7; ++t) {
      const double boundary = std::ldexp(1.0, int(2 * t));
      if (variance >= boundary) bin = t + 1;
      if (std::fabs(variance - boundary) < 0.01 * boundary) near = true;
    }
    if (near) continue;
    const kt::Verdict &v = env.verdict_log()[first + i];
    env.expect(v.cls == bin, "frame %zu: length variance %.3f belongs in bin %u, the tree gave %u", i, variance, bin,
               v.cls);
  }
}

}  // namespace tb
