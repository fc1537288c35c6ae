#include <algorithm>

#include "tb_util.h"

namespace tb {

namespace {

std::vector<Frame> mixed_traffic(Env &env) {
  std::vector<Frame> frames;
  for (const char *trace : {"random_flows", "random_new_flows", "tree_traffic", "four_flows_one_set", "alias_flows",
                            "parser_vlan", "parser_ipv6", "parser_truncated", "parser_late_keep", "parser_ip_version",
                            "parser_short_payload", "parser_ipv6_jumbo_len", "entropy_payloads", "parser_icmp"}) {
    const std::vector<Frame> more = env.pcap(trace);
    frames.insert(frames.end(), more.begin(), more.end());
  }
  std::shuffle(frames.begin(), frames.end(), env.rng());
  for (Frame &frame : frames) frame.port = uint8_t(env.rng()() & 3);
  inject_keep_faults(frames, env.rng(), 0.01);
  return frames;
}

Ready random_ready(std::mt19937_64 &rng) {
  switch (rng() % 5) {
    case 0:
      return Ready::random(0.2 + 0.8 * double(rng() % 100) / 100.0);
    case 1:
      return Ready::stalls(unsigned(10 + rng() % 200), unsigned(rng() % 400));
    default:
      return Ready::always();
  }
}

// One register step of the kind software does while traffic runs. Refused
// writes are legal here, and the model decides whether each refusal was right.
void random_action(Env &env) {
  std::mt19937_64 &rng = env.rng();
  switch (rng() % 12) {
    case 0: {
      const uint32_t ctrl = ctrl_value(rng() & 1, rng() % 4 == 0, unsigned(rng() % 3), unsigned(4 + rng() % 5),
                                       unsigned(8 + rng() % 5));
      env.write(kCtrl, ctrl);
      break;
    }
    case 1:
      env.write(kEntThr, uint32_t(rng() & 0xFFFF));
      break;
    case 2: {
      const Program program = (rng() & 1) ? random_full_tree(rng) : random_shallow_tree(rng, unsigned(rng() % 8), 0.2);
      for (unsigned i = 0; i < kt::kNodes; ++i) env.write(uint16_t(kNode + 4 * i), program[i]);
      env.write(kCmd, kCmdCommit);
      break;
    }
    case 3:
      env.write(kCmd, kCmdFlush);
      break;
    case 4:
      env.write(kAgeInterval, uint32_t(rng() % 4 ? rng() % 8 : 0));
      break;
    case 5:
      env.write(kAgeTimeout, uint32_t(rng() % 3 ? rng() % 20000 : 0));
      break;
    case 6:
      env.write(kTscale, uint32_t(rng() % 12));
      break;
    case 7:
      env.ready_pkt(random_ready(rng));
      env.ready_vrd(random_ready(rng));
      env.ready_exp(random_ready(rng));
      break;
    case 8:
      env.set_pacing(rng() & 1 ? Pacing::line_rate : Pacing::random_gaps, double(rng() % 4));
      break;
    case 9:
      env.set_time_rate(std::array<double, 4>{1e9 / 480e6, 0.5, 20.0, 300.0}[rng() % 4]);
      break;
    case 10:
      read_all_counters(env);
      break;
    default:
      env.read(uint16_t(kNode + 4 * (rng() % kt::kNodes)));
      env.read(kCtrl);
      env.read(kTscale);
      break;
  }
}

}  // namespace

TB_TEST(random, random_mix) {
  env.set_watchdog(3000000);
  start(env, kt::kCtrlReset | 1u);
  env.load_program(random_full_tree(env.rng()));
  const std::vector<Frame> frames = mixed_traffic(env);
  env.set_pacing(Pacing::random_gaps, 1.0);
  env.set_beat_gaps(0.05);

  size_t next = 0;
  while (next < frames.size()) {
    while (env.source_pending() < 64 && next < frames.size()) env.send(frames[next++]);
    env.step(50 + env.rng()() % 1500);
    random_action(env);
  }
  env.wait_until([&] { return env.source_idle(); }, 1000000, "the traffic to be sent");

  // Settle: aging off, the last flush walk over, every record out
  env.write(kAgeInterval, 0);
  env.wait_until([&] { return !(env.status() & kFlushBusy); }, 2000000, "a running flush to end");
  env.drain();
  env.flush_and_wait(2000000);
  env.drain();
  env.expect(check_flow_lives(env) == 0, "flows left after the last flush");
  env.expect(env.verdicts_seen() == frames.size(), "%zu frames, %llu verdicts", frames.size(),
             (unsigned long long)env.verdicts_seen());
  read_all_counters(env);
}

}  // namespace tb
