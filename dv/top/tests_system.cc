#include "tb_util.h"

namespace tb {

namespace {

// Mixed traffic with exports: random flows, flows that always evict, mixed classes
std::vector<Frame> busy_traffic(Env &env) {
  std::vector<Frame> frames = slice(env.pcap("random_flows"), 0, 1200);
  const std::vector<Frame> evicting = slice(env.pcap("random_new_flows"), 0, 600);
  frames.insert(frames.end(), evicting.begin(), evicting.end());
  const std::vector<Frame> mixed = slice(env.pcap("tree_traffic"), 0, 300);
  frames.insert(frames.end(), mixed.begin(), mixed.end());
  return frames;
}

void backpressure_run(Env &env, const Ready &pkt, const Ready &vrd, const Ready &exp, bool check_frame_stalls) {
  env.set_watchdog(1500000);
  start(env);
  env.load_program(random_full_tree(env.rng()));
  if (env.write(kAgeTimeout, 0)) env.error("AGE_TIMEOUT write got PSLVERR");
  if (env.write(kAgeInterval, 5)) env.error("AGE_INTERVAL write got PSLVERR");
  env.ready_pkt(pkt);
  env.ready_vrd(vrd);
  env.ready_exp(exp);
  env.set_pacing(Pacing::line_rate);
  std::vector<Frame> frames = busy_traffic(env);
  inject_keep_faults(frames, env.rng(), 0.02);
  env.clear_measurements();
  env.send(frames);
  env.wait_until([&] { return env.source_idle(); }, 1200000, "the traffic to be sent");
  const Measurements measured = env.measured();
  if (env.write(kAgeInterval, 0)) env.error("AGE_INTERVAL write got PSLVERR");
  env.drain();
  env.expect(env.verdicts_seen() == frames.size(), "%zu frames, %llu verdicts", frames.size(),
             (unsigned long long)env.verdicts_seen());

  // With m_pkt always ready a started frame is never held
  if (check_frame_stalls)
    env.expect(measured.stalls == measured.frame_stalls, "%llu stalls inside frames with m_pkt always ready",
               (unsigned long long)(measured.stalls - measured.frame_stalls));
  env.figure("input_stall_cycles", double(measured.stalls), "cycles");
  env.flush_and_wait(2000000);
  env.drain();
  check_flow_lives(env);
  read_all_counters(env);
}

// A frame whose label is given, from a trace
Frame labelled(Env &env, const std::string &trace, const std::string &label) {
  for (const Frame &frame : env.pcap(trace))
    if (frame.label == label) return frame;
  throw Abort{"no frame " + label + " in " + trace};
}

// Plans an APB write to complete in the cycle of a frame's first beat, plus
// `offset` cycles. The source must be idle and tready high.
Env::ApbResult write_at_first_beat(Env &env, const std::vector<Frame> &frames, uint16_t addr, uint32_t data,
                                   int offset) {
  const uint64_t begin = env.cycle();
  const size_t index = env.accept_log().size();
  env.hold_until(begin + 4);
  env.send(frames);
  env.step(uint64_t(3 + offset));
  const unsigned handle = env.apb_post(true, addr, data);
  env.wait_until([&] { return env.apb_done(handle) && env.accept_log().size() > index; }, 100, "the APB write");
  const Env::ApbResult result = env.apb_result(handle);
  env.expect(env.accept_log().size() > index && env.accept_log()[index] == begin + 4,
             "the first frame was not accepted in its planned cycle");
  env.expect(result.cycle == begin + 4 + uint64_t(offset), "the write completed in cycle %llu, planned %llu",
             (unsigned long long)result.cycle, (unsigned long long)(begin + 4 + uint64_t(offset)));
  return result;
}

struct FirstBeatMeet {
  Env::ApbResult write;
  uint64_t offered = 0;
  uint64_t accepted = 0;
};

// Offers a frame's first beat in the setup phase (phase 0) or the access phase
// (phase 1) of a TSCALE write. The source must be idle and tready high.
FirstBeatMeet tscale_meets_first_beat(Env &env, const Frame &frame, uint32_t value, unsigned phase) {
  FirstBeatMeet meet;
  const size_t index = env.accept_log().size();
  meet.offered = env.cycle() + 4;
  env.hold_until(meet.offered);
  env.send(frame);
  env.step(4 - phase);
  const unsigned handle = env.apb_post(true, kTscale, value);
  env.wait_until([&] { return env.apb_done(handle) && env.accept_log().size() > index; }, 100,
                 "the TSCALE write and the first beat");
  if (!env.apb_done(handle) || env.accept_log().size() <= index) throw Abort{"TSCALE write or first beat missing"};
  meet.write = env.apb_result(handle);
  meet.accepted = env.accept_log()[index];
  env.expect(meet.write.cycle == meet.offered + 1 - phase, "the TSCALE write completed in cycle %llu, planned %llu",
             (unsigned long long)meet.write.cycle, (unsigned long long)(meet.offered + 1 - phase));
  return meet;
}

}  // namespace

// BACKPRESSURE
TB_TEST(backpressure, bp_pkt) {
  backpressure_run(env, Ready::stalls(40, 160), Ready::always(), Ready::always(), false);
}

TB_TEST(backpressure, bp_vrd) {
  backpressure_run(env, Ready::always(), Ready::stalls(30, 300), Ready::always(), true);
}

TB_TEST(backpressure, bp_exp) {
  backpressure_run(env, Ready::always(), Ready::always(), Ready::stalls(20, 400), true);
}

TB_TEST(backpressure, bp_all) {
  backpressure_run(env, Ready::stalls(50, 90), Ready::stalls(70, 130), Ready::stalls(110, 170), false);
}

TB_TEST(backpressure, bp_random) {
  backpressure_run(env, Ready::random(0.6), Ready::random(0.3), Ready::random(0.2), false);
}

// m_pkt held: the slice takes two beats. A frame whose record needs a third
// beat gets no verdict until m_pkt moves, a two-beat frame may get its verdict.
TB_TEST(backpressure, bp_pkt_hold) {
  env.set_watchdog(100000);
  start(env);
  env.load_program(constant_tree(5, 1));
  const Frame long_frame = labelled(env, "parser_late_keep", "long_clean");
  const Frame short_frame = labelled(env, "parser_short_payload", "udp_pay10");
  for (const Frame &frame : {long_frame, short_frame}) {
    const uint64_t beats = env.beats_accepted();
    const uint64_t verdicts = env.verdicts_seen();
    env.ready_pkt(Ready::never());
    env.send(frame);
    env.step(400);
    env.expect(env.beats_accepted() - beats == std::min(2u, frame.beats()),
               "%llu beats accepted with m_pkt held, the slice holds two",
               (unsigned long long)(env.beats_accepted() - beats));
    if (frame.beats() > 2) {
      env.expect(env.verdicts_seen() == verdicts, "a verdict left before its record's beats entered");
    }
    env.ready_pkt(Ready::always());
    env.drain();
    env.expect(env.verdicts_seen() == verdicts + 1, "no verdict after m_pkt was released");
  }

  // Released one beat at a time
  env.ready_pkt(Ready::stalls(1, 40));
  env.send(long_frame);
  env.send(short_frame);
  env.wait_until([&] { return env.source_idle(); }, 20000, "the frames to pass");
  env.drain();
  env.expect(env.verdicts_seen() == 4, "%llu verdicts, expected 4", (unsigned long long)env.verdicts_seen());
}

// RESETS
TB_TEST(reset, reset_mid_traffic) {
  env.set_watchdog(1500000);
  std::vector<Frame> frames = busy_traffic(env);
  inject_keep_faults(frames, env.rng(), 0.02);
  for (unsigned round = 0; round < 4; ++round) {
    start(env);
    env.load_program(random_full_tree(env.rng()));
    if (env.write(kAgeTimeout, 0)) env.error("AGE_TIMEOUT write got PSLVERR");
    if (env.write(kAgeInterval, 3)) env.error("AGE_INTERVAL write got PSLVERR");
    if (round == 2 && env.write(kCmd, kCmdFlush)) env.error("flush command got PSLVERR");
    env.ready_pkt(Ready::random(0.7));
    env.ready_vrd(Ready::stalls(20, 60));
    env.ready_exp(Ready::random(0.3));
    env.set_pacing(Pacing::random_gaps, 0.5);
    env.send(frames);

    // Reset in the middle of a frame, with every output busy
    env.step(3000 + env.rng()() % 4000);
    env.wait_until([&] { return env.source_mid_frame(); }, 50000, "a frame in progress");
    env.note("round %u: reset after %llu packets and %llu verdicts", round,
             (unsigned long long)env.packets_accepted(), (unsigned long long)env.verdicts_seen());
    env.clear_source();
    env.reset(1 + round * 3);
    env.ready_all(Ready::always());
  }

  // The last epoch runs to the end and is checked in full
  start(env);
  env.ready_all(Ready::random(0.8));
  env.send(slice(frames, 0, 800));
  env.drain(800000);
  env.expect(env.verdicts_seen() == 800, "%llu verdicts after the last reset, expected 800",
             (unsigned long long)env.verdicts_seen());
  for (const kt::Verdict &v : env.verdict_log())
    env.expect(v.no_program, "verdicts after reset must carry the no-program flag");
  check_flow_lives(env);
  read_all_counters(env);
}

TB_TEST(reset, reset_first_cycle) {
  env.set_watchdog(200000);
  start(env);
  const std::vector<Frame> frames = slice(env.pcap("smoke"), 0, 4);
  run(env, frames);

  for (unsigned low : {1u, 4u}) {
    env.send(frames);
    env.step(3);
    env.clear_source();
    env.assert_reset();
    env.step(low);

    // An APB read, a write and a frame all start in the first cycle after rst_ni rises
    const unsigned id = env.apb_post(false, kId);
    const uint32_t ctrl = ctrl_value(1, 0, 1, 5, 9);
    const unsigned write = env.apb_post(true, kCtrl, ctrl);
    const unsigned readback = env.apb_post(false, kCtrl);
    const unsigned status = env.apb_post(false, kStatus);
    env.send(frames);
    env.release_reset();
    const uint64_t release = env.cycle();
    env.wait_until([&] { return env.apb_done(status); }, 200, "the APB accesses after reset");
    env.expect(env.apb_result(id).data == kt::kIdValue && !env.apb_result(id).slverr, "ID read 0x%08x after reset",
               env.apb_result(id).data);
    env.expect(!env.apb_result(write).slverr, "CTRL write after reset got PSLVERR");
    env.expect(env.apb_result(readback).data == ctrl, "CTRL reads 0x%08x, wrote 0x%08x",
               env.apb_result(readback).data, ctrl);
    env.expect(!(env.apb_result(status).data & kInitDone), "INIT_DONE set right after reset");

    // The first beat waits for the sweep of 2,048 sets
    env.wait_until([&] { return env.packets_accepted() > 0; }, 10000, "the first beat after reset");
    const uint64_t wait = env.accept_log().front() - release;
    env.figure("sweep_cycles", double(wait), "cycles");
    env.expect(wait >= 2048, "first beat accepted %llu cycles after reset, before the sweep could end",
               (unsigned long long)wait);
    env.expect(env.status() & kInitDone, "INIT_DONE clear after the first beat was accepted");
    env.drain();
    env.expect(env.verdicts_seen() == frames.size(), "%llu verdicts after reset, expected %zu",
               (unsigned long long)env.verdicts_seen(), frames.size());
  }
  read_all_counters(env);
}

// REGISTERS
TB_TEST(registers, regs_reset_values) {
  env.set_watchdog(100000);

  // Read during the sweep, then after it
  for (int pass = 0; pass < 2; ++pass) {
    env.expect(env.read(kId) == kt::kIdValue, "ID");
    env.expect(env.read(kCtrl) == 0x00000A80u, "CTRL reset value");
    env.expect(env.read(kEntThr) == 0, "ENT_THR reset value");
    env.expect(env.read(kTscale) == 0, "TSCALE reset value");
    env.expect(env.read(kAgeTimeout) == 0xFFFFFFFFu, "AGE_TIMEOUT reset value");
    env.expect(env.read(kAgeInterval) == 0, "AGE_INTERVAL reset value");
    env.expect(env.read(kCmd) == 0, "CMD reads 0");
    env.expect(env.read(kOccupancy) == 0, "OCCUPANCY reset value");
    env.expect(env.read(kInflight) == 0, "INFLIGHT reset value");
    for (uint16_t addr = kRxPkts; addr <= kExports + kCounterHigh; addr = uint16_t(addr + 4))
      env.expect(env.read(addr) == 0, "counter word 0x%03x reset value", addr);
    const uint32_t status = env.status();
    const uint32_t known = kInitDone | kFlushBusy | kBank0Valid | kBank1Valid | kShadowBusy;
    env.expect((status & known) == (pass ? kInitDone : 0u), "STATUS 0x%08x %s the sweep", status,
               pass ? "after" : "during");
    env.expect((status >> 7) == 0, "STATUS reserved bits set: 0x%08x", status);
    if (pass == 0) {
      env.expect(!env.sweep_done(), "the reads took longer than the sweep");
      env.wait_sweep();
      env.step(8);
      env.expect(env.status() & kIdle, "STATUS.IDLE clear in an empty, idle block");
    }
  }
}

TB_TEST(registers, regs_pslverr) {
  env.set_watchdog(300000);
  env.wait_sweep();

  // Unmapped addresses
  std::vector<uint16_t> unmapped = {0x028, 0x02C, 0x040, 0x0FC, 0x198, 0x19C, 0x200, 0x3FC, 0x7FC, 0x800, 0x900, 0xFFC};
  for (uint16_t addr : unmapped) {
    env.expect(env.read_full(addr).slverr, "read of unmapped 0x%03x must get PSLVERR", addr);
    env.expect(env.write(addr, 0x12345678), "write to unmapped 0x%03x must get PSLVERR", addr);
  }
  env.expect(!env.read_full(0x7F8).slverr, "node 254 must be mapped");

  // Read-only registers
  std::vector<uint16_t> read_only = {kId, kStatus, kOccupancy, kInflight};
  for (uint16_t addr : read_only) {
    const uint32_t before = env.read(addr);
    env.expect(env.write(addr, ~before), "write to read-only 0x%03x must get PSLVERR", addr);
    env.expect(env.read(addr) == before, "read-only 0x%03x changed", addr);
  }

  // Strobes
  for (uint8_t strb : {0x0, 0x1, 0x7, 0xE, 0xB}) {
    env.expect(env.write(kCtrl, ctrl_value(0, 1, 1, 5, 9), strb), "CTRL write with strobes %x must get PSLVERR", strb);
    env.expect(env.write(kAgeTimeout, 7, strb), "AGE_TIMEOUT write with strobes %x must get PSLVERR", strb);
    env.expect(env.write(uint16_t(kNode + 8), leaf_word(1, 1), strb), "node write with strobes %x must get PSLVERR",
               strb);
    env.expect(env.write(kHits, 1, strb), "counter write with strobes %x must get PSLVERR", strb);
  }
  env.expect(env.read(kCtrl) == 0xA80 && env.read(kAgeTimeout) == 0xFFFFFFFFu, "refused writes changed a register");

  // CTRL ranges
  struct Bad {
    unsigned m, n, k;
  };
  for (const Bad &bad : {Bad{3, 8, 10}, Bad{0, 0, 10}, Bad{0, 3, 10}, Bad{0, 9, 10}, Bad{0, 15, 10}, Bad{0, 8, 0},
                         Bad{0, 8, 7}, Bad{0, 8, 13}, Bad{0, 8, 15}}) {
    env.expect(env.write(kCtrl, ctrl_value(1, 1, bad.m, bad.n, bad.k)),
               "CTRL with m %u n %u k %u must get PSLVERR", bad.m, bad.n, bad.k);
    env.expect(env.read(kCtrl) == 0xA80, "a refused CTRL write changed CTRL");
  }
  for (const Bad &good : {Bad{2, 4, 8}, Bad{1, 8, 12}, Bad{0, 6, 11}}) {
    const uint32_t value = ctrl_value(1, 0, good.m, good.n, good.k);
    env.expect(!env.write(kCtrl, value | 0xFFFFF000u), "CTRL with m %u n %u k %u was refused", good.m, good.n, good.k);
    env.expect(env.read(kCtrl) == value, "CTRL reserved bits must read 0");
  }
  env.expect(!env.write(kCtrl, 0xA80), "CTRL reset value write refused");

  // Other fields
  env.expect(!env.write(kEntThr, 0xFFFF1234u), "ENT_THR write refused");
  env.expect(env.read(kEntThr) == 0x1234, "ENT_THR keeps bits 15:0 only");
  for (uint32_t value : {21u, 25u, 31u}) {
    env.expect(env.write(kTscale, value), "TSCALE %u must get PSLVERR", value);
    env.expect(env.read(kTscale) == 0, "a refused TSCALE write changed it");
  }
  env.expect(!env.write(kTscale, 20), "TSCALE 20 on an empty, idle block must be accepted");
  env.expect(!env.write(kTscale, 0), "TSCALE 0 on an empty, idle block must be accepted");
  env.expect(!env.write(kAgeInterval, 0xDEADBEEFu) && env.read(kAgeInterval) == 0xDEADBEEFu, "AGE_INTERVAL is 32 bits");
  env.expect(!env.write(kAgeInterval, 0), "AGE_INTERVAL write refused");

  // CMD: a flush while flushing refuses both actions of the write
  env.expect(!env.write(kCmd, 0), "CMD write of 0 refused");
  env.expect(env.read(kCmd) == 0, "CMD must read 0");
  env.program(constant_tree(2, 1));
  env.expect(!env.write(kCmd, kCmdFlush), "flush refused");
  const uint32_t before = env.status();
  env.expect(before & kFlushBusy, "FLUSH_BUSY must be set after the flush command");
  env.expect(env.write(kCmd, kCmdFlush | kCmdCommit), "flush and commit while flushing must get PSLVERR");
  const uint32_t after = env.status();
  env.expect((after & (kActiveBank | kBank0Valid | kBank1Valid)) == (before & (kActiveBank | kBank0Valid | kBank1Valid)),
             "the refused write committed a bank (STATUS 0x%08x then 0x%08x)", before, after);
  env.expect(!env.commit(), "commit alone while flushing must be accepted");
  env.wait_until([&] { return !(env.status() & kFlushBusy); }, 100000, "the flush to end");
}

// Byte offsets 1 to 3 of registers of every kind and of the node window
TB_TEST(registers, regs_unaligned) {
  env.set_watchdog(100000);
  env.wait_sweep();
  const std::vector<uint16_t> bases = {kCtrl, kAgeTimeout, kCmd, kStatus, kRxPkts, kNode + 8};
  for (uint16_t base : bases) {
    for (uint16_t offset = 1; offset < 4; ++offset) {
      const uint16_t addr = uint16_t(base + offset);
      env.expect(env.read_full(addr).slverr, "read of unaligned 0x%03x must get PSLVERR", addr);
      env.expect(env.write(addr, 0x12345678), "write to unaligned 0x%03x must get PSLVERR", addr);
    }
  }
  env.expect(env.read(kCtrl) == 0xA80 && env.read(kAgeTimeout) == 0xFFFFFFFFu, "refused writes changed a register");
  env.expect(!(env.status() & kFlushBusy), "a refused CMD write started a flush");
}

// Reads whose PWDATA changes from the setup to the access phase. APB4 gives
// PWDATA no meaning on a read, so the completer must answer as usual.
TB_TEST(registers, apb_read_data_free) {
  env.set_watchdog(100000);
  constexpr uint32_t kSetupPwdata = 0x12345678;
  constexpr uint32_t kAccessPwdata = 0x9ABCDEF0;
  auto check_read = [&](uint16_t addr, uint32_t want, const char *name) {
    const Env::ApbResult result = env.read_with_pwdata(addr, kSetupPwdata, kAccessPwdata);
    env.expect(result.waits == 0, "%s read took %u wait states", name, result.waits);
    env.expect(!result.slverr, "%s read got PSLVERR", name);
    env.expect(result.data == want, "%s read 0x%08x, expected 0x%08x", name, result.data, want);
  };

  // STATUS of an empty, idle block after the sweep
  env.wait_sweep();
  env.step(8);
  check_read(kStatus, kInitDone | kIdle, "STATUS");

  // CTRL after an ordinary write
  const uint32_t ctrl = ctrl_value(1, 0, 2, 5, 12);
  env.expect(!env.write(kCtrl, ctrl), "CTRL write 0x%08x got PSLVERR", ctrl);
  check_read(kCtrl, ctrl, "CTRL");

  // RX_PKTS preset below a carry, then counted up across it by traffic
  const uint64_t preset = 0x00000007FFFFFFF8ull;
  env.expect(!env.write(kRxPkts + kCounterHigh, uint32_t(preset >> 32)), "RX_PKTS high word write refused");
  env.expect(!env.write(kRxPkts, uint32_t(preset)), "RX_PKTS low word write refused");
  const std::vector<Frame> frames = slice(env.pcap("random_flows"), 0, 20);
  run(env, frames);
  env.expect(env.packets_accepted() == frames.size(), "%llu packets accepted, %zu sent",
             (unsigned long long)env.packets_accepted(), frames.size());
  const uint64_t count = preset + env.packets_accepted();
  check_read(kRxPkts, uint32_t(count), "RX_PKTS low word");
  check_read(kRxPkts + kCounterHigh, uint32_t(count >> 32), "RX_PKTS high word");
  read_all_counters(env);
}

TB_TEST(registers, regs_tscale) {
  env.set_watchdog(300000);
  start(env);
  const std::vector<Frame> frames = slice(env.pcap("random_flows"), 0, 100);
  run(env, frames);
  env.expect(env.read(kOccupancy) > 0, "flows expected in the table");
  env.expect(env.write(kTscale, 5), "TSCALE change with flows present must get PSLVERR");
  env.expect(env.read(kTscale) == 0, "a refused TSCALE write changed it");
  env.expect(!env.write(kTscale, 0), "writing the current TSCALE must be accepted");

  env.flush_and_wait(100000);
  env.drain();
  env.expect(!env.write(kTscale, 5), "TSCALE change after a flush must be accepted");
  env.expect(env.read(kTscale) == 5, "TSCALE did not take 5");

  env.set_time_rate(7.0);
  run(env, frames);
  env.expect(!env.write(kTscale, 5), "writing the current TSCALE with flows present must be accepted");
  env.expect(env.write(kTscale, 6), "TSCALE change with flows present must get PSLVERR");
  env.flush_and_wait(100000);
  env.drain();
  check_flow_lives(env);
  read_all_counters(env);
}

TB_TEST(registers, regs_tscale_in_flight) {
  env.set_watchdog(300000);
  start(env);

  // A keyed packet held in the parser by m_pkt, with an empty table
  env.ready_pkt(Ready::never());
  env.send(labelled(env, "parser_late_keep", "long_clean"));
  env.wait_until([&] { return env.packets_accepted() == 1; }, 5000, "the first beat");
  env.step(20);
  env.expect(env.write(kTscale, 3), "TSCALE change with a packet in the parser must get PSLVERR");
  env.ready_pkt(Ready::always());
  env.drain();
  env.expect(env.write(kTscale, 3), "TSCALE change with the packet's flow in the table must get PSLVERR");
  env.flush_and_wait(100000);
  env.drain();

  // A packet that is not keyed, held the same way
  env.ready_pkt(Ready::never());
  env.send(labelled(env, "parser_non_ip", "long_non_ip"));
  env.wait_until([&] { return env.packets_accepted() == 2; }, 5000, "the first beat");
  env.step(20);
  env.expect(env.write(kTscale, 3), "TSCALE change with a non-keyed packet in the parser must get PSLVERR");
  env.ready_pkt(Ready::always());
  env.drain();
  env.expect(env.read(kTscale) == 0, "a refused TSCALE write changed it");

  // A first beat in the setup phase is in the parser by the access phase
  const Frame arp = labelled(env, "parser_non_ip", "arp");
  const FirstBeatMeet setup = tscale_meets_first_beat(env, arp, 3, 0);
  env.expect(setup.accepted == setup.offered, "a first beat in the setup phase of a TSCALE write was held");
  env.expect(setup.write.slverr, "TSCALE change with a first beat in its setup phase must get PSLVERR");
  env.drain();
  env.expect(env.read(kTscale) == 0, "a refused TSCALE write changed it");

  // A first beat in the access phase waits one cycle, so the block is still idle
  const FirstBeatMeet access = tscale_meets_first_beat(env, arp, 3, 1);
  env.expect(access.accepted == access.offered + 1, "a first beat in the access phase of a TSCALE write was taken in cycle %llu, offered in %llu",
             (unsigned long long)access.accepted, (unsigned long long)access.offered);
  env.expect(!access.write.slverr, "TSCALE change on an empty, idle block must be accepted");
  env.drain();
  env.expect(env.read(kTscale) == 3, "TSCALE did not take 3");
  read_all_counters(env);
}

// A keyed frame offered in the setup and in the access phase of a TSCALE
// write. The flushed record shows the scale its arrival was taken in.
TB_TEST(registers, regs_tscale_first_beat) {
  env.set_watchdog(300000);
  start(env);
  env.set_time_mode(TimeMode::frame_stamps);
  Frame frame = labelled(env, "parser_late_keep", "long_clean");
  const uint64_t stalls = env.stalls_since_reset();

  struct Case {
    unsigned phase;
    uint32_t value;
    bool slverr;
    unsigned scale;  // of the packet's arrival
  };
  const Case cases[] = {{0, 4, true, 0}, {1, 4, false, 4}, {0, 4, false, 4}, {1, 6, false, 6}, {1, 21, true, 6}};
  uint64_t time_ns = 5000000;
  uint64_t held = 0;
  for (const Case &c : cases) {
    frame.time_ns = time_ns += 777777;
    const size_t exports = env.export_log().size();
    const FirstBeatMeet meet = tscale_meets_first_beat(env, frame, c.value, c.phase);
    env.expect(meet.accepted == meet.offered + c.phase, "phase %u: first beat offered in cycle %llu, taken in %llu",
               c.phase, (unsigned long long)meet.offered, (unsigned long long)meet.accepted);
    env.expect(meet.write.slverr == c.slverr, "phase %u: TSCALE %u got PSLVERR %d, expected %d", c.phase, c.value,
               meet.write.slverr, c.slverr);
    held += c.phase;
    env.drain();
    env.flush_and_wait(100000);
    env.drain();
    const std::vector<kt::ExportRecord> flushed = exports_of(env, kt::ExportReason::flushed, exports);
    if (env.expect(flushed.size() == 1, "phase %u: %zu flushed records, expected 1", c.phase, flushed.size()))
      env.expect(flushed[0].last == uint32_t(time_ns >> c.scale), "phase %u: arrival %u, expected %llu at scale %u",
                 c.phase, flushed[0].last, (unsigned long long)(time_ns >> c.scale), c.scale);
  }
  env.expect(env.stalls_since_reset() - stalls == held, "%llu stall cycles, %llu first beats held",
             (unsigned long long)(env.stalls_since_reset() - stalls), (unsigned long long)held);
  env.expect(env.read(kRxStalls) == env.stalls_since_reset(), "RX_STALLS %u, %llu stall cycles driven",
             env.read(kRxStalls), (unsigned long long)env.stalls_since_reset());
  read_all_counters(env);
}

TB_TEST(registers, regs_same_cycle) {
  env.set_watchdog(200000);
  start(env, ctrl_value(0, 0, 0, 8, 10));
  const Frame ten = labelled(env, "parser_short_payload", "udp_pay10");
  const Frame zero = labelled(env, "parser_short_payload", "tcp_pay13");
  env.set_pacing(Pacing::back_to_back);

  // CTRL: m from 64 to 128 bits, with 80 payload bits
  Env::ApbResult result = write_at_first_beat(env, {ten, ten}, kCtrl, ctrl_value(0, 0, 1, 8, 10), 0);
  env.drain();
  env.expect(!result.slverr, "CTRL write got PSLVERR");
  size_t last = env.verdict_log().size();
  env.expect(!env.verdict_log()[last - 2].entropy_invalid, "the packet in the write's cycle must use m = 64");
  env.expect(env.verdict_log()[last - 1].entropy_invalid, "the next packet must use m = 128");
  env.expect(!env.write(kCtrl, ctrl_value(0, 0, 0, 8, 10)), "CTRL write got PSLVERR");

  // ENT_THR: zero payload, so the estimate is low once the threshold is above it
  result = write_at_first_beat(env, {zero, zero}, kEntThr, 0xFFFF, 0);
  env.drain();
  last = env.verdict_log().size();
  env.expect(!env.verdict_log()[last - 2].entropy_low, "the packet in the write's cycle must use threshold 0");
  env.expect(env.verdict_log()[last - 1].entropy_low, "the next packet must use threshold 0xFFFF");

  // RX_PKTS read in the cycle of a first beat returns the old count
  const uint64_t before = env.packets_accepted();
  const uint64_t begin = env.cycle();
  env.hold_until(begin + 4);
  env.send(zero);
  env.step(3);
  const unsigned handle = env.apb_post(false, kRxPkts);
  env.wait_until([&] { return env.apb_done(handle); }, 100, "the read");
  env.expect(env.apb_result(handle).cycle == env.accept_log().back(), "the read missed the first beat's cycle");
  env.expect(env.apb_result(handle).data == before, "RX_PKTS read %u in the cycle of a first beat, expected %llu",
             env.apb_result(handle).data, (unsigned long long)before);
  env.drain();
  read_all_counters(env);
}

// Counters preset near 2^32 and 2^64 and carried or wrapped by traffic,
// read in pairs while it runs
TB_TEST(registers, regs_counter_preset) {
  env.set_watchdog(1000000);
  start(env);
  struct Preset {
    uint16_t addr;
    uint64_t value;
  };
  const Preset presets[] = {{kRxPkts, 0xFFFFFFFFFFFFFFF0ull}, {kVerdicts, 0x00000000FFFFFFF8ull},
                            {kHits, 0x00000002FFFFFFFFull}};
  for (const Preset &preset : presets) {
    env.expect(!env.write(uint16_t(preset.addr + kCounterHigh), uint32_t(preset.value >> 32)),
               "high word write to 0x%03x refused", preset.addr);
    env.expect(!env.write(preset.addr, uint32_t(preset.value)), "low word write to 0x%03x refused", preset.addr);
    env.expect(env.read(preset.addr) == uint32_t(preset.value), "low word 0x%03x after the preset", preset.addr);
    env.expect(env.read(uint16_t(preset.addr + kCounterHigh)) == uint32_t(preset.value >> 32),
               "high word 0x%03x after the preset", preset.addr);
  }

  const std::vector<Frame> frames = slice(env.pcap("random_flows"), 0, 100);
  env.set_pacing(Pacing::random_gaps, 1.0);
  env.send(frames);
  while (!env.source_idle()) {
    read_all_counters(env);
    env.step(20);
  }
  env.drain();
  read_all_counters(env);

  const uint64_t packets = env.packets_accepted();
  const uint64_t verdicts = env.verdicts_seen();
  const uint64_t rx = presets[0].value + packets;
  const uint64_t sent = presets[1].value + verdicts;
  env.expect(packets == frames.size() && verdicts == frames.size(), "%llu packets and %llu verdicts",
             (unsigned long long)packets, (unsigned long long)verdicts);
  env.expect(env.read(kRxPkts) == uint32_t(rx) && env.read(kRxPkts + kCounterHigh) == uint32_t(rx >> 32),
             "RX_PKTS did not wrap to %llu", (unsigned long long)rx);
  env.expect(env.read(kVerdicts) == uint32_t(sent) && env.read(kVerdicts + kCounterHigh) == uint32_t(sent >> 32),
             "VERDICTS did not carry to 0x%016llx", (unsigned long long)sent);
}

// VERDICTS cleared (high word, then low word) with one verdict sent in each
// cycle from five before to one after the low-word write's access phase,
// then preset to 0xFFFFFFFF with a verdict whose increment lands at or right
// after the write's edge, then RX_PKTS cleared around a first beat in the
// same way. A port event in cycle t counts at edge t + 1, and the write keeps
// only increments that land after its own edge.
TB_TEST(registers, counter_clear_near_event) {
  env.set_watchdog(400000);
  start(env);
  constexpr int kDelay = 1;
  uint64_t early = 0;
  uint64_t release = 0;
  env.ready_vrd(Ready::by([&](uint64_t cycle) { return cycle == early || cycle == release; }));
  const std::vector<Frame> frames = slice(env.pcap("random_flows"), 0, 25);
  size_t next = 0;

  // Two verdicts wait on m_vrd. The first leaves well ahead of the write, the
  // second at its offset from the low-word write's access phase in cycle w.
  auto write_near_verdict = [&](uint32_t high, uint32_t low, int offset, bool read_back) {
    if (next + 2 > frames.size()) throw Abort{"out of frames"};
    env.send(frames[next++]);
    env.send(frames[next++]);
    env.wait_until([&] { return env.source_idle(); }, 2000, "the frames to be sent");
    env.step(150);
    const uint64_t sent = env.verdicts_seen();
    early = env.cycle() + 2;
    const uint64_t w = env.cycle() + 14;
    release = uint64_t(int64_t(w) + offset);
    env.step(4);
    if (env.verdicts_seen() != sent + 1) throw Abort{"no verdict was waiting on m_vrd"};
    env.step(w - 3 - env.cycle());
    env.apb_post(true, kVerdicts + kCounterHigh, high);
    const unsigned write = env.apb_post(true, kVerdicts, low);
    unsigned read_low = 0;
    unsigned read_high = 0;
    if (read_back) {
      read_low = env.apb_post(false, kVerdicts);
      read_high = env.apb_post(false, kVerdicts + kCounterHigh);
    }
    env.wait_until([&] { return env.apb_idle() && env.cycle() > release; }, 100, "the writes and the verdict");
    if (env.apb_result(write).cycle != w) throw Abort{"the low-word write missed its planned cycle"};
    if (env.verdicts_seen() != sent + 2 || env.verdict_cycles().back() != release)
      throw Abort{"the second verdict missed its planned cycle"};
    if (!read_back) return uint64_t(0);
    return uint64_t(env.apb_result(read_high).data) << 32 | env.apb_result(read_low).data;
  };

  // CLEARS
  for (int offset = -5; offset <= 1; ++offset) {
    write_near_verdict(0, 0, offset, false);
    env.step(10);
    const uint64_t want = offset + kDelay > 0 ? 1 : 0;
    const uint32_t low = env.read(kVerdicts);
    const uint32_t high = env.read(kVerdicts + kCounterHigh);
    env.expect(low == want && high == 0, "verdict %d cycles from the clear: VERDICTS 0x%08x%08x, expected %llu",
               offset, high, low, (unsigned long long)want);
  }

  // PRESETS across the carry, read back at once
  for (int offset = -kDelay; offset <= 1 - kDelay; ++offset) {
    const uint64_t count = write_near_verdict(5, 0xFFFFFFFF, offset, true);
    const uint64_t want = offset + kDelay > 0 ? 0x600000000ull : 0x5FFFFFFFFull;
    env.expect(count == want, "verdict %d cycles from the preset: VERDICTS 0x%016llx, expected 0x%016llx", offset,
               (unsigned long long)count, (unsigned long long)want);
  }

  env.ready_vrd(Ready::always());
  env.drain();

  // RX_PKTS cleared around a first beat held until its planned cycle
  for (int offset = -5; offset <= 1; ++offset) {
    if (next >= frames.size()) throw Abort{"out of frames"};
    const uint64_t accepted = env.packets_accepted();
    const uint64_t w = env.cycle() + 14;
    const uint64_t beat = uint64_t(int64_t(w) + offset);
    env.hold_until(beat);
    env.send(frames[next++]);
    env.step(w - 3 - env.cycle());
    env.apb_post(true, kRxPkts + kCounterHigh, 0);
    const unsigned write = env.apb_post(true, kRxPkts, 0);
    env.wait_until([&] { return env.apb_idle() && env.packets_accepted() > accepted; }, 100,
                   "the write and the first beat");
    if (env.apb_result(write).cycle != w) throw Abort{"the low-word write missed its planned cycle"};
    if (env.accept_log().back() != beat) throw Abort{"the first beat missed its planned cycle"};
    env.step(10);
    const uint64_t want = offset + kDelay > 0 ? 1 : 0;
    const uint32_t low = env.read(kRxPkts);
    const uint32_t high = env.read(kRxPkts + kCounterHigh);
    env.expect(low == want && high == 0, "first beat %d cycles from the clear: RX_PKTS 0x%08x%08x, expected %llu",
               offset, high, low, (unsigned long long)want);
    env.wait_until([&] { return env.source_idle(); }, 2000, "the frame to be sent");
  }

  env.drain();
  read_all_counters(env);
}

TB_TEST(registers, regs_counters) {
  env.set_watchdog(1000000);
  start(env, kt::kCtrlReset | 1u);
  env.load_program(random_full_tree(env.rng()));
  if (env.write(kEntThr, 0xA000)) env.error("ENT_THR write got PSLVERR");
  std::vector<Frame> frames = env.pcap("tree_traffic");
  for (const char *trace : {"parser_late_keep", "parser_ipv6_jumbo_len", "parser_truncated", "parser_fragment"}) {
    const std::vector<Frame> more = env.pcap(trace);
    frames.insert(frames.end(), more.begin(), more.end());
  }
  const std::vector<Frame> evicting = slice(env.pcap("random_new_flows"), 0, 300);
  frames.insert(frames.end(), evicting.begin(), evicting.end());
  env.ready_all(Ready::random(0.7));
  env.set_pacing(Pacing::random_gaps, 1.0);
  env.send(frames);

  // Reads while traffic runs, then settled reads
  while (!env.source_idle()) {
    read_all_counters(env);
    env.step(300);
  }
  env.drain();
  env.flush_and_wait(200000);
  env.drain();
  read_all_counters(env);
  env.expect(env.read(kRxPkts) == env.packets_accepted(), "RX_PKTS differs from the packets accepted");
  env.expect(env.read(kVerdicts) == env.verdicts_seen(), "VERDICTS differs from the verdicts received");
  env.expect(env.read(kExports) == env.exports_seen(), "EXPORTS differs from the exports received");
  env.expect(env.read(kRxStalls) == env.stalls_since_reset(), "RX_STALLS %u, %llu stall cycles driven",
             env.read(kRxStalls), (unsigned long long)env.stalls_since_reset());
  uint64_t ports = 0;
  for (unsigned port = 0; port < 4; ++port) ports += env.read(uint16_t(kRxPort0 + kCounterStride * port));
  env.expect(ports == env.packets_accepted(), "RX_PORT0..3 sum to %llu", (unsigned long long)ports);
  check_flow_lives(env);
}

}  // namespace tb
