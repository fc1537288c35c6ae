#include "kp_util.h"

namespace kp_tb {

using namespace kp;

// Every word of the map and a few holes, unaligned and read-only accesses;
// the model checks data and PSLVERR of each access.
KP_TEST(regs, regs_map) {
  // An access in the first cycle after reset is held until the block is out of reset
  env.assert_reset();
  env.step(4);
  const unsigned early = env.post(false, kRegId);
  env.release_reset();
  env.wait_until([&] { return env.posted_done(early); }, 200, "the first APB access after reset");
  const ApbResult first = env.posted(early);
  env.expect(first.data == kIdValue && !first.slverr, "first read after reset: 0x%08x, PSLVERR %d", first.data,
             first.slverr);

  setup(env, false);
  for (unsigned addr = 0; addr < 0x200; addr += 4) env.read(uint16_t(addr));
  for (unsigned addr : {0x001u, 0x002u, 0x043u, 0x085u, 0x106u, 0xFFCu, 0x800u}) env.read(uint16_t(addr));
  for (unsigned addr : {0x000u, 0x008u, 0x00Cu, 0x100u, 0x12Cu, 0x13Cu, 0x010u, 0x03Cu, 0x140u, 0x042u})
    env.write(uint16_t(addr), 0xFFFFFFFF);
  for (unsigned strobes = 0; strobes < 0xF; ++strobes) {
    env.write(kRegClass + 8, 0xFFF, uint8_t(strobes));
    env.write(kRegCtrl, 3, uint8_t(strobes));
    env.write(kRegProfT, 0x12345, uint8_t(strobes));
    env.write(kRegProfTol, 77, uint8_t(strobes));
  }
  for (unsigned addr = 0; addr < 0x180; addr += 4) env.read(uint16_t(addr));
  env.check_counters();
}

// E7: class-map and profile encodings. Reserved bits read zero, a profile
// carries no role, and the shadow is seen only after PROF_TOL.
KP_TEST(regs, regs_encodings) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  for (unsigned round = 0; round < 8; ++round) {
    for (unsigned cls = 0; cls < kClasses; ++cls) env.write(uint16_t(kRegClass + 4 * cls), uint32_t(rng()));
    for (unsigned cls = 0; cls < kClasses; ++cls) env.read(uint16_t(kRegClass + 4 * cls));
    for (unsigned p = 0; p < kProfiles; ++p) {
      const uint32_t word = uint32_t(rng());
      env.write(uint16_t(kRegProfT + 8 * p), word);
      env.read(uint16_t(kRegProfT + 8 * p));
      env.write(uint16_t(kRegProfTol + 8 * p), uint32_t(rng()) >> (rng() % 32));
      env.read(uint16_t(kRegProfT + 8 * p));
      env.read(uint16_t(kRegProfTol + 8 * p));
    }
    env.step(20);
    env.read(kRegMaxTol);
  }
  // A pacer role written into a profile's reserved bits changes nothing
  env.write(kRegProfT + 8 * 2, byte_time(32768, 12) | 0xFFE00000u);
  env.write(kRegProfTol + 8 * 2, 1000 | 0xC0000000u);
  env.read(kRegProfT + 8 * 2);
  env.read(kRegProfTol + 8 * 2);
  env.step(20);
  env.read(kRegMaxTol);
  env.check_counters();
}

// E8: limits of T and tolerance
KP_TEST(regs, regs_profile_limits) {
  setup(env, false);
  struct Pair {
    uint32_t t;
    uint32_t tol;
  };
  const Pair pairs[] = {
      {byte_time(65535, 26), 327675}, {byte_time(65535, 26), 327676}, {byte_time(65535, 27), 0},
      {byte_time(0, 0), 0x3FFFFFFF},  {byte_time(40000, 25), 0x3FFFFFFF}, {byte_time(41943, 5), 0},
      {byte_time(65535, 31), 0},      {byte_time(1, 31), 0x3FFFFFFF},  {byte_time(32768, 26), 0x3FFFFFFF},
      {byte_time(32768, 27), 0},      {byte_time(64000, 21), 1000000},
  };
  unsigned p = 0;
  for (const Pair &pair : pairs) {
    const unsigned index = p++ % kProfiles;
    env.write(uint16_t(kRegProfT + 8 * index), pair.t);
    const bool slverr = env.write(uint16_t(kRegProfTol + 8 * index), pair.tol);
    env.expect(slverr == !profile_in_range(pair.t, pair.tol), "profile 0x%06x tol %u: PSLVERR %d", pair.t,
               pair.tol, slverr);
    env.read(uint16_t(kRegProfT + 8 * index));
    env.read(uint16_t(kRegProfTol + 8 * index));
  }
  env.step(20);
  env.read(kRegMaxTol);
}

// 64-bit counters preset near 2^32 and 2^64, carried or wrapped by traffic
// and read in pairs while it runs. Every class is unmetered, so every packet
// is green.
KP_TEST(regs, regs_counter_preset) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  struct Preset {
    uint16_t addr;
    uint64_t value;
  };
  const Preset presets[] = {{kRegPvdOut, 0xFFFFFFFFFFFFFFF8ull},
                            {kRegPktsGreen, 0x00000001FFFFFFF0ull},
                            {kRegBytesGreen, 0x00000000FFFF0000ull}};
  for (const Preset &preset : presets) {
    env.expect(!env.write(uint16_t(preset.addr + kCounterHigh), uint32_t(preset.value >> 32)),
               "high word write to 0x%03x refused", preset.addr);
    env.expect(!env.write(preset.addr, uint32_t(preset.value)), "low word write to 0x%03x refused", preset.addr);
    const uint32_t low = env.read(preset.addr);
    const uint32_t high = env.read(uint16_t(preset.addr + kCounterHigh));
    env.expect((uint64_t(high) << 32 | low) == preset.value, "0x%03x reads 0x%08x%08x after its preset",
               preset.addr, high, low);
  }

  const unsigned frames = 200;
  uint64_t bytes = 0;
  for (unsigned i = 0; i < frames; ++i) {
    const unsigned length = 64 + unsigned(rng() % 1400);
    bytes += length;
    env.send(frame_of(class_flow(1, i % 20), length), verdict_word(rng, 1));
  }
  while (!env.source().idle()) {
    for (const Preset &preset : presets) {
      env.read(preset.addr);
      env.read(uint16_t(preset.addr + kCounterHigh));
    }
    env.step(5);
  }
  env.drain();
  for (const Preset &preset : presets) {
    const uint64_t added = preset.addr == kRegBytesGreen ? bytes : frames;
    const uint64_t want = preset.value + added;
    const uint32_t low = env.read(preset.addr);
    const uint32_t high = env.read(uint16_t(preset.addr + kCounterHigh));
    env.expect((uint64_t(high) << 32 | low) == want, "0x%03x reads 0x%08x%08x after the traffic, want 0x%016llx",
               preset.addr, high, low, (unsigned long long)want);
  }
  finish_checks(env);
}

// Reads whose PWDATA changes between the setup and access phases, with PSTRB
// 0. APB4 drives PWDATA for writes only, so each read must still end in its
// first access cycle with the register's value.
KP_TEST(regs, apb_read_data_free) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  auto read_free = [&](const char *name, uint16_t addr, uint32_t want) {
    env.wait_until([&] { return env.apb_idle(); }, 100, "the APB port to go idle");
    const uint64_t setup_cycle = env.cycle();
    const unsigned handle = env.post_read(addr, 0x12345678, 0x9ABCDEF0);
    env.wait_until([&] { return env.posted_done(handle); }, 100, "a read with free PWDATA");
    const ApbResult result = env.posted(handle);
    env.expect(result.cycle == setup_cycle + 1, "%s read: setup in cycle %llu, PREADY in cycle %llu", name,
               (unsigned long long)setup_cycle, (unsigned long long)result.cycle);
    env.expect(!result.slverr, "%s read got PSLVERR", name);
    env.expect(result.data == want, "%s read 0x%08x, want 0x%08x", name, result.data, want);
  };

  // CTRL
  env.expect(!env.write(kRegCtrl, 3), "CTRL write got PSLVERR");
  read_free("CTRL", kRegCtrl, 3);
  env.expect(env.read(kRegCtrl) == 3, "CTRL changed by a read");
  env.expect(!env.write(kRegCtrl, 0), "CTRL write got PSLVERR");

  // STATUS: sweep done and no time step
  read_free("STATUS", kRegStatus, kStatusInitDone);

  // PVD_OUT across the carry into its high word
  const uint64_t preset = 0x00000003FFFFFFFEull;
  const unsigned frames = 4;
  env.expect(!env.write(kRegPvdOut + kCounterHigh, uint32_t(preset >> 32)), "PVD_OUT high word write refused");
  env.expect(!env.write(kRegPvdOut, uint32_t(preset)), "PVD_OUT low word write refused");
  for (unsigned i = 0; i < frames; ++i) env.send(frame_of(class_flow(1, i), 64 + 100 * i), verdict_word(rng, 1));
  env.drain();
  const uint64_t count = env.model().counter(kPvdOut);
  env.expect(count == preset + frames, "model PVD_OUT 0x%016llx after %u frames", (unsigned long long)count, frames);
  read_free("PVD_OUT low word", kRegPvdOut, uint32_t(count));
  read_free("PVD_OUT high word", kRegPvdOut + kCounterHigh, uint32_t(count >> 32));
  finish_checks(env);
}

// PVD_OUT cleared (high word, then low word) with one extended verdict sent
// in each cycle from five before to one after the low-word write's access
// phase, then preset to 0xFFFFFFFF with an extended verdict whose increment
// lands at or right after the write's edge. A transfer on m_pvd in cycle t
// counts at edge t + 2, and the write keeps only increments that land after
// its own edge.
KP_TEST(regs, counter_clear_near_event) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  constexpr int kDelay = 2;
  uint64_t early = 0;
  uint64_t release = 0;
  env.ready_pvd(Ready::by([&](uint64_t cycle) { return cycle == early || cycle == release; }));
  unsigned flow = 0;

  // Two extended verdicts wait on m_pvd. The first leaves well ahead of the
  // write, the second at its offset from the low-word write's access phase
  // in cycle w.
  auto write_near_pvd = [&](uint32_t high, uint32_t low, int offset, bool read_back) {
    for (unsigned i = 0; i < 2; ++i) env.send(frame_of(class_flow(1, flow++), 64), verdict_word(rng, 1));
    env.wait_until([&] { return env.source().idle(); }, 2000, "the frames to be sent");
    env.step(150);
    const uint64_t sent = env.pvd_seen();
    early = env.cycle() + 2;
    const uint64_t w = env.cycle() + 14;
    release = uint64_t(int64_t(w) + offset);
    env.step(4);
    if (env.pvd_seen() != sent + 1) throw Abort{"no extended verdict was waiting on m_pvd"};
    env.step(w - 3 - env.cycle());
    env.post(true, kRegPvdOut + kCounterHigh, high);
    const unsigned write = env.post(true, kRegPvdOut, low);
    unsigned read_low = 0;
    unsigned read_high = 0;
    if (read_back) {
      read_low = env.post(false, kRegPvdOut);
      read_high = env.post(false, kRegPvdOut + kCounterHigh);
    }
    env.wait_until([&] { return env.apb_idle() && env.cycle() > release; }, 100, "the writes and the verdict");
    if (env.posted(write).cycle != w) throw Abort{"the low-word write missed its planned cycle"};
    if (env.pvd_seen() != sent + 2 || env.pvd_cycles().back() != release)
      throw Abort{"the second extended verdict missed its planned cycle"};
    if (!read_back) return uint64_t(0);
    return uint64_t(env.posted(read_high).data) << 32 | env.posted(read_low).data;
  };

  // CLEARS
  for (int offset = -5; offset <= 1; ++offset) {
    write_near_pvd(0, 0, offset, false);
    env.step(10);
    const uint64_t want = offset + kDelay > 0 ? 1 : 0;
    const uint32_t low = env.read(kRegPvdOut);
    const uint32_t high = env.read(kRegPvdOut + kCounterHigh);
    env.expect(low == want && high == 0, "extended verdict %d cycles from the clear: PVD_OUT 0x%08x%08x, "
               "expected %llu", offset, high, low, (unsigned long long)want);
  }

  // PRESETS across the carry, read back at once
  for (int offset = -kDelay; offset <= 1 - kDelay; ++offset) {
    const uint64_t count = write_near_pvd(5, 0xFFFFFFFF, offset, true);
    const uint64_t want = offset + kDelay > 0 ? 0x600000000ull : 0x5FFFFFFFFull;
    env.expect(count == want, "extended verdict %d cycles from the preset: PVD_OUT 0x%016llx, expected 0x%016llx",
               offset, (unsigned long long)count, (unsigned long long)want);
  }

  // A settled clear lets the final check compare PVD_OUT with the model again
  env.ready_pvd(Ready::always());
  env.drain();
  env.write(kRegPvdOut + kCounterHigh, 0);
  env.write(kRegPvdOut, 0);
  finish_checks(env);
}

}  // namespace kp_tb
