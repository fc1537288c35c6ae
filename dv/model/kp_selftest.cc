#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "kp_frames.h"
#include "kp_model.h"
#include "kt_model.h"

using namespace kp;

namespace {

int failures = 0;
int checks = 0;

void expect_equal(uint64_t got, uint64_t want, const std::string &what) {
  ++checks;
  if (got != want) {
    ++failures;
    std::printf("FAIL %s: got %llu, want %llu\n", what.c_str(), (unsigned long long)got,
                (unsigned long long)want);
  }
}

void section(const char *name) { std::printf("-- %s\n", name); }

constexpr uint64_t kT0 = 1000000;  // ns

// Verdict word of a class, with a sequence number to tell packets apart
uint64_t verdict_of(unsigned cls, unsigned seq) { return uint64_t(cls) << 13 | uint64_t(seq) << 27; }

// A flow whose candidate sets are `set` in sub-table 0 and `other` in sub-table 1
Record keyed(uint16_t set, uint32_t tag, uint64_t time_ns, unsigned length, uint16_t other = 0) {
  Record record;
  record.keyed = true;
  record.sets = {set, other};
  record.tag = tag;
  record.length = length;
  record.now = tat_units(time_ns);
  return record;
}

Record unkeyed(uint64_t time_ns, unsigned length) {
  Record record = keyed(0, 0, time_ns, length);
  record.keyed = false;
  return record;
}

void set_profile(Engine &engine, unsigned index, uint32_t byte_time_word, uint32_t tolerance) {
  expect_equal(engine.apb_write(kRegProfT + 8 * index, byte_time_word, 0xF, 0), 0, "PROF_T write");
  expect_equal(engine.apb_write(kRegProfTol + 8 * index, tolerance, 0xF, 0), 0, "PROF_TOL write");
}

void set_class(Engine &engine, unsigned cls, const ClassEntry &entry) {
  expect_equal(engine.apb_write(kRegClass + 4 * cls, entry.word(), 0xF, 0), 0, "CLASS write");
}

Extended meter(Engine &engine, const Record &record, unsigned cls, unsigned seq = 0) {
  const uint64_t data = verdict_of(cls, seq);
  return engine.meter(record, data, engine.snapshot(data));
}

ClassEntry policer(unsigned profile, bool red_drop) {
  ClassEntry entry;
  entry.a_en = true;
  entry.a_prof = profile;
  entry.red_drop = red_drop;
  return entry;
}

ClassEntry pacer(unsigned profile) {
  ClassEntry entry;
  entry.b_en = true;
  entry.b_pacer = true;
  entry.b_prof = profile;
  return entry;
}

// INCREMENT
void test_increment() {
  section("increment rounding");
  // 2^-24 ns per byte times 2^EXP: L * MAN * 2^EXP / 2^18 units
  expect_equal(increment(1, byte_time(1, 16)), 0, "0.25 unit rounds down");
  expect_equal(increment(1, byte_time(1, 17)), 1, "0.5 unit ties up");
  expect_equal(increment(3, byte_time(1, 17)), 2, "1.5 units tie up");
  expect_equal(increment(5, byte_time(1, 17)), 3, "2.5 units tie up");
  expect_equal(increment(1, byte_time(3, 16)), 1, "0.75 unit rounds up");
  expect_equal(increment(3, byte_time(43690, 0)), 0, "131070 / 2^18 rounds down");
  // 1 Mb/s is 8,000 ns per byte: MAN 64,000, EXP 21
  expect_equal(increment(1000, byte_time(64000, 21)), 512000000, "1000 bytes at 1 Mb/s is 8 ms");
  expect_equal(increment(9000, byte_time(64000, 21)), 4608000000ull, "9000 bytes at 1 Mb/s is 72 ms");
  // 100 Gb/s: MAN 41,943, EXP 5, 64 bytes: 64 * 41943 * 32 / 2^18 = 327.68 units
  expect_equal(increment(64, byte_time(41943, 5)), 328, "64 bytes at 100 Gb/s");
  // Largest product: 16383 * 65535 * 2^31 / 2^18
  expect_equal(increment(16383, byte_time(65535, 31)), 16383ull * 65535ull * 8192ull, "largest increment");
}

// PROFILE RANGE
void test_range() {
  section("profile range and shadow");
  // 16383 * 65535 = 2^30 - 81919, so at EXP 26 the room left is 81919 * 2^26 = 327676 * 2^24
  expect_equal(profile_in_range(byte_time(65535, 26), 327675), 1, "one below the limit");
  expect_equal(profile_in_range(byte_time(65535, 26), 327676), 0, "exactly 2^56");
  expect_equal(profile_in_range(byte_time(65535, 27), 0), 0, "T alone out of range");
  expect_equal(profile_in_range(byte_time(0, 0), 0x3FFFFFFF), 1, "largest tolerance alone");
  expect_equal(profile_in_range(byte_time(40000, 25), 0x3FFFFFFF), 1, "100 kb/s, largest tolerance");

  Engine engine;
  expect_equal(engine.apb_write(kRegProfT + 8 * 3, byte_time(65535, 26), 0xF, 10), 0, "PROF_T to shadow");
  expect_equal(engine.apb_read(kRegProfT + 8 * 3, 11, true).data, 0, "shadow not read back");
  expect_equal(engine.apb_write(kRegProfTol + 8 * 3, 327676, 0xF, 12), 1, "PROF_TOL out of range");
  expect_equal(engine.apb_read(kRegProfT + 8 * 3, 13, true).data, 0, "refused pair leaves T");
  expect_equal(engine.apb_read(kRegProfTol + 8 * 3, 13, true).data, 0, "refused pair leaves TOL");
  expect_equal(engine.apb_write(kRegProfTol + 8 * 3, 327675, 0xF, 14), 0, "PROF_TOL in range");
  expect_equal(engine.apb_read(kRegProfT + 8 * 3, 15, true).data, 0x1AFFFF, "committed T");
  expect_equal(engine.apb_read(kRegProfTol + 8 * 3, 15, true).data, 327675, "committed TOL");
  expect_equal(engine.apb_read(kRegMaxTol, 15, true).mask, 0, "MAX_TOL open within 16 cycles");
  expect_equal(engine.apb_read(kRegMaxTol, 31, true).data, 327675, "MAX_TOL settled");
  expect_equal(engine.apb_write(kRegProfTol + 8 * 3, 0xC0000005, 0xF, 40), 0, "TOL upper bits ignored");
  expect_equal(engine.apb_read(kRegProfTol + 8 * 3, 41, true).data, 5, "TOL is 30 bits");
}

// REGISTER MAP
void test_registers() {
  section("register map");
  Engine engine;
  expect_equal(engine.apb_read(kRegId, 0, true).data, 0x4B500101, "ID");
  expect_equal(engine.apb_read(kRegCtrl, 0, true).data, 0, "CTRL reset");
  expect_equal(engine.apb_read(0x010, 0, true).slverr, 1, "hole after MAX_TOL");
  expect_equal(engine.apb_read(0x03C, 0, true).slverr, 1, "hole before CLASS");
  expect_equal(engine.apb_read(0x07C, 0, true).slverr, 0, "CLASS[15]");
  expect_equal(engine.apb_read(0x0FC, 0, true).slverr, 0, "PROF_TOL[15]");
  expect_equal(engine.apb_read(0x178, 0, true).slverr, 0, "PVD_OUT");
  expect_equal(engine.apb_read(0x17C, 0, true).slverr, 0, "PVD_OUT high word");
  expect_equal(engine.apb_read(0x180, 0, true).slverr, 1, "after PVD_OUT");
  expect_equal(engine.apb_read(0x042, 0, true).slverr, 1, "unaligned read");
  expect_equal(engine.apb_write(kRegId, 1, 0xF, 0), 1, "write to ID");
  expect_equal(engine.apb_write(kRegPktsGreen, 1, 0x7, 0), 1, "counter write without all strobes");
  expect_equal(engine.apb_write(kRegBytesRed + kCounterHigh, 0xFFFFFFFF, 0xF, 0), 0, "counter high word write");
  expect_equal(engine.apb_write(kRegBytesRed, 0xFFFFFFF0, 0xF, 0), 0, "counter low word write");
  expect_equal(engine.counter(kBytesRed) == 0xFFFFFFFFFFFFFFF0ull, 1, "preset count");
  expect_equal(engine.apb_read(kRegPktsGreen, 0, true).data, 0, "PKTS_GREEN low word");
  expect_equal(engine.apb_read(kRegBytesRed + kCounterHigh, 0, true).data, 0, "latch after a low-word read");
  expect_equal(engine.apb_read(kRegBytesRed, 0, true).data, 0xFFFFFFF0, "BYTES_RED low word");
  expect_equal(engine.apb_read(kRegBytesRed + kCounterHigh, 0, true).data, 0xFFFFFFFF, "BYTES_RED high word");
  expect_equal(engine.apb_write(kRegMaxTol, 1, 0xF, 0), 1, "write to MAX_TOL");
  expect_equal(engine.apb_write(kRegClass, 0xFFF, 0x7, 0), 1, "write without all strobes");
  expect_equal(engine.apb_read(kRegClass, 0, true).data, 0, "refused write changes nothing");
  expect_equal(engine.apb_write(kRegClass + 4, 0xFFFFFFFF, 0xF, 0), 0, "CLASS write");
  expect_equal(engine.apb_read(kRegClass + 4, 0, true).data, 0xFFF, "CLASS is 12 bits");
  expect_equal(engine.apb_write(kRegCtrl, 0xFFFFFFFF, 0xF, 0), 0, "CTRL write");
  expect_equal(engine.apb_read(kRegCtrl, 0, true).data, 3, "CTRL is 2 bits");
  expect_equal(engine.apb_write(kRegProfT, 0xFFFFFFFF, 0xF, 0), 0, "PROF_T write");
  expect_equal(engine.apb_write(kRegProfTol, 0, 0xF, 0), 1, "MAN 65535 EXP 31 refused");
  expect_equal(engine.apb_read(kRegStatus, 0, true).mask, 0xFFFFFFFC, "STATUS reserved bits");
}

// 1 Mb/s POLICER
void test_one_megabit() {
  section("1 Mb/s policer, 1000 and 9000 bytes");
  Engine engine;
  set_profile(engine, 1, byte_time(64000, 21), 0);
  set_class(engine, 2, policer(1, true));

  // 1000 bytes every 4 ms against 8 ms per frame
  const Colour want[6] = {Colour::green, Colour::red, Colour::green, Colour::red, Colour::green, Colour::red};
  for (unsigned i = 0; i < 6; ++i) {
    const Extended e = meter(engine, keyed(17, 0xABC, kT0 + 4000000ull * i, 1000), 2, i);
    expect_equal(unsigned(e.colour), unsigned(want[i]), "1000 B colour " + std::to_string(i));
    expect_equal(e.drop, want[i] == Colour::red, "1000 B drop " + std::to_string(i));
    expect_equal(unsigned(e.cause), want[i] == Colour::red ? 1 : 0, "1000 B cause " + std::to_string(i));
    expect_equal(e.a_applied, 1, "A applied");
    expect_equal(e.b_applied, 0, "B not applied");
  }
  // Green at 0, 8 and 16 ms: TAT is 24 ms
  expect_equal(engine.way(0, 17, 0).tat_a, tat_units(kT0 + 24000000), "TAT after three green");
  expect_equal(engine.counter(kPktsGreen), 3, "PKTS_GREEN");
  expect_equal(engine.counter(kPktsRed), 3, "PKTS_RED");
  expect_equal(engine.counter(kBytesRed), 3000, "BYTES_RED");
  expect_equal(engine.counter(kDropRed), 3, "DROP_RED");

  // One nanosecond early is red
  const Extended early = meter(engine, keyed(17, 0xABC, kT0 + 24000000 - 1, 1000), 2);
  expect_equal(unsigned(early.colour), 2, "1 ns before the TAT");

  // 9000 bytes every 36 ms against 72 ms per frame
  Engine jumbo;
  set_profile(jumbo, 1, byte_time(64000, 21), 0);
  set_class(jumbo, 2, policer(1, true));
  for (unsigned i = 0; i < 8; ++i) {
    const Extended e = meter(jumbo, keyed(9, 0x55, kT0 + 36000000ull * i, 9000), 2, i);
    expect_equal(unsigned(e.colour), i % 2 ? 2 : 0, "9000 B colour " + std::to_string(i));
  }
  expect_equal(jumbo.way(0, 9, 0).tat_a, tat_units(kT0 + 4 * 72000000ull), "9000 B TAT");
}

// TWO-RATE MARKER
void test_two_rate() {
  section("two-rate marker at the colour boundaries");
  Engine engine;
  // A: 16 ns per byte, tau 1000 ns. B: 8 ns per byte, tau 500 ns. 100 bytes: 1600 and 800 ns.
  set_profile(engine, 4, byte_time(32768, 13), 1000);
  set_profile(engine, 5, byte_time(32768, 12), 500);
  ClassEntry entry = policer(4, false);
  entry.b_en = true;
  entry.b_prof = 5;
  set_class(engine, 7, entry);

  struct Step {
    uint64_t at;
    Colour colour;
    uint64_t tat_a;
    uint64_t tat_b;
  };
  const Step steps[] = {
      {0, Colour::green, 1600, 800},      // new: both conform
      {300, Colour::yellow, 1600, 1600},  // B at 500, A at 1300
      {1099, Colour::red, 1600, 1600},    // B at 501
      {1100, Colour::green, 3200, 2400},  // B at 500, A at 500
      {2200, Colour::green, 4800, 3200},  // A at exactly 1000
      {3799, Colour::yellow, 4800, 4599}, // A at 1001, B behind
  };
  unsigned i = 0;
  for (const Step &step : steps) {
    const Extended e = meter(engine, keyed(100, 0x777, kT0 + step.at, 100), 7, i);
    const std::string name = "step " + std::to_string(i++);
    expect_equal(unsigned(e.colour), unsigned(step.colour), name + " colour");
    expect_equal(e.drop, 0, name + " marked, not dropped");
    expect_equal(engine.way(0, 100, 0).tat_a, tat_units(kT0 + step.tat_a), name + " TAT A");
    expect_equal(engine.way(0, 100, 0).tat_b, tat_units(kT0 + step.tat_b), name + " TAT B");
  }
  expect_equal(engine.counter(kPktsYellow), 2, "PKTS_YELLOW");
  expect_equal(engine.counter(kBytesYellow), 200, "BYTES_YELLOW");
  expect_equal(engine.counter(kPktsRed), 1, "PKTS_RED");
  expect_equal(engine.counter(kDropRed), 0, "DROP_RED");
}

// PACER
void test_pacer() {
  section("pacer with horizon and overflow");
  Engine engine;
  // 8 ns per byte, 125 bytes: 1000 ns. Horizon 2500 ns.
  set_profile(engine, 2, byte_time(32768, 12), 2500);
  set_class(engine, 3, pacer(2));
  struct Step {
    uint64_t at;
    uint32_t delay;
    bool drop;
    uint64_t tat_b;
  };
  const Step steps[] = {
      {0, 0, false, 1000},       {10, 990, false, 2000},   {10, 1990, false, 3000},
      {500, 2500, false, 4000},  // at the horizon
      {1499, 0, true, 4000},     // 2501 ns: overflow
      {1500, 2500, false, 5000},
  };
  unsigned i = 0;
  for (const Step &step : steps) {
    const Extended e = meter(engine, keyed(1, 0x42, kT0 + step.at, 125), 3, i);
    const std::string name = "pace " + std::to_string(i++);
    expect_equal(e.delay, step.delay, name + " delay");
    expect_equal(e.drop, step.drop, name + " drop");
    expect_equal(unsigned(e.cause), step.drop ? 2 : 0, name + " cause");
    expect_equal(unsigned(e.colour), 0, name + " green");
    expect_equal(e.pacer, 1, name + " pacer flag");
    expect_equal(engine.way(0, 1, 0).tat_b, tat_units(kT0 + step.tat_b), name + " TAT B");
  }
  expect_equal(engine.counter(kDropPace), 1, "DROP_PACE");

  // Delay truncates to whole ns: 1 byte at 2^-6 ns per byte is 0.25 unit
  Engine fine;
  set_profile(fine, 0, byte_time(1, 18), 100);  // 2^-6 ns per byte, 1 unit per byte
  set_class(fine, 0, pacer(0));
  meter(fine, keyed(2, 1, kT0, 127), 0);
  const Extended e = meter(fine, keyed(2, 1, kT0, 60), 0);
  expect_equal(e.delay, 1, "127 units is 1 ns");
}

// E5: RED MARKED THROUGH THE PACER
void test_red_through_pacer() {
  section("marked red at twice the policed rate through a pacer");
  Engine engine;
  // A polices at 16 ns per byte, tau 0; B paces at the same rate, horizon 100 us
  set_profile(engine, 0, byte_time(32768, 13), 0);
  set_profile(engine, 1, byte_time(32768, 13), 100000);
  ClassEntry entry = policer(0, false);
  entry.b_en = true;
  entry.b_pacer = true;
  entry.b_prof = 1;
  set_class(engine, 5, entry);
  // 100 bytes every 800 ns, A allows one every 1600 ns
  const Colour colours[6] = {Colour::green, Colour::red, Colour::green, Colour::red, Colour::green, Colour::red};
  uint64_t last_release = 0;
  for (unsigned i = 0; i < 6; ++i) {
    const uint64_t at = kT0 + 800ull * i;
    const Extended e = meter(engine, keyed(50, 9, at, 100), 5, i);
    const std::string name = "packet " + std::to_string(i);
    expect_equal(unsigned(e.colour), unsigned(colours[i]), name + " colour");
    expect_equal(e.drop, 0, name + " delivered");
    expect_equal(e.delay, 800ull * i, name + " delay");
    const uint64_t release = at + e.delay;
    if (i) expect_equal(release - last_release, 1600, name + " released at the pacer rate");
    last_release = release;
  }
}

// E10 / TWELVE WAYS WITH DEBT
void test_shared_pair() {
  section("candidate sets with twelve debt-holding ways");
  Engine engine;
  set_profile(engine, 0, byte_time(32768, 12), 0);  // 8 ns per byte, 100 bytes 800 ns
  set_class(engine, 1, policer(0, true));
  // Flows of sets 7 and 8 alternate between the sub-tables, sub-table 0 first
  for (unsigned tag = 1; tag <= 12; ++tag) {
    const Extended e = meter(engine, keyed(7, tag, kT0, 100, 8), 1);
    const unsigned sub = (tag - 1) % 2, way = (tag - 1) / 2;
    expect_equal(e.shared, 0, "flow " + std::to_string(tag) + " inserted");
    expect_equal(engine.way(sub, sub ? 8 : 7, way).tag, tag, "flow " + std::to_string(tag) + " placed");
  }
  const Extended thirteenth = meter(engine, keyed(7, 13, kT0 + 1, 100, 8), 1);
  expect_equal(thirteenth.shared, 1, "thirteenth flow on the shared pair");
  expect_equal(unsigned(thirteenth.colour), 0, "new shared pair conforms");
  expect_equal(engine.pair(1).tat_a, tat_units(kT0 + 801), "shared pair TAT");
  const Extended fourteenth = meter(engine, keyed(7, 14, kT0 + 2, 100, 8), 1);
  expect_equal(fourteenth.shared, 1, "fourteenth flow shares the pair");
  expect_equal(unsigned(fourteenth.colour), 2, "pair in debt is red");
  expect_equal(fourteenth.drop, 1, "and dropped");
  // A flow that shares only set 7 finds its other set empty
  const Extended apart = meter(engine, keyed(7, 15, kT0 + 3, 100, 9), 1);
  expect_equal(apart.shared, 0, "flow with a free second set");
  expect_equal(engine.way(1, 9, 0).tag, 15, "inserted in sub-table 1");
  // At kT0 + 800 the twelve ways are idle: the thirteenth flow takes way 0 of sub-table 0
  const Extended later = meter(engine, keyed(7, 13, kT0 + 800, 100, 8), 1);
  expect_equal(later.shared, 0, "idle way replaced");
  expect_equal(engine.way(0, 7, 0).tag, 13, "lowest idle way");
  const Extended first = meter(engine, keyed(7, 1, kT0 + 800, 100, 8), 1);
  expect_equal(first.shared, 0, "evicted flow inserted again");
  expect_equal(unsigned(first.colour), 0, "idle flow starts new");
  expect_equal(engine.way(1, 8, 0).tag, 1, "sub-table 1 has fewer busy ways");
  expect_equal(engine.counter(kShared), 2, "SHARED");
  // A hit keeps its way
  const Extended hit = meter(engine, keyed(7, 13, kT0 + 801, 100, 8), 1);
  expect_equal(unsigned(hit.colour), 2, "hit in debt");
  expect_equal(engine.way(0, 7, 0).tag, 13, "hit way unchanged");
}

// TWO-CHOICE RULE
void test_two_choice() {
  section("two-choice insertion and hits in either sub-table");
  Engine engine;
  set_profile(engine, 0, byte_time(32768, 12), 0);  // 100 bytes 800 ns, 1500 bytes 12 us
  set_class(engine, 1, policer(0, false));
  auto place_is = [&](uint32_t tag, uint16_t set, uint16_t other, unsigned sub, unsigned way, const std::string &name) {
    const std::optional<Place> place = engine.find(keyed(set, tag, kT0, 64, other));
    expect_equal(place.has_value(), 1, name + ": flow present");
    if (!place) return;
    expect_equal(place->sub_table, sub, name + ": sub-table");
    expect_equal(place->set, sub ? other : set, name + ": set");
    expect_equal(place->way, way, name + ": way");
  };

  // Flow 1 goes idle first, every other flow holds 12 us of debt
  meter(engine, keyed(40, 1, kT0, 100, 41), 1);
  place_is(1, 40, 41, 0, 0, "tie goes to sub-table 0");
  meter(engine, keyed(40, 2, kT0, 1500, 41), 1);
  place_is(2, 40, 41, 1, 0, "fewer busy ways in sub-table 1");
  meter(engine, keyed(40, 3, kT0, 1500, 41), 1);
  place_is(3, 40, 41, 0, 1, "tie again");
  meter(engine, keyed(40, 4, kT0, 1500, 50), 1);
  place_is(4, 40, 50, 1, 0, "empty set of sub-table 1 wins");
  meter(engine, keyed(60, 5, kT0, 1500, 41), 1);
  place_is(5, 60, 41, 0, 0, "empty set of sub-table 0 wins");
  expect_equal(engine.busy_ways(0, 40, tat_units(kT0)), 2, "busy ways of set 40");

  // Hit in sub-table 1, back to back and later
  const uint64_t started = engine.contexts_started();
  const Extended hit = meter(engine, keyed(40, 2, kT0 + 1, 100, 41), 1);
  expect_equal(unsigned(hit.colour), 2, "hit in sub-table 1 meets its debt");
  expect_equal(engine.contexts_started(), started, "a hit starts no context");
  place_is(2, 40, 41, 1, 0, "hit way kept");

  // At kT0 + 1000 flow 1 is idle: busy ways 1 against 1, and way 2 is invalid
  const uint64_t t1 = kT0 + 1000;
  meter(engine, keyed(40, 6, t1, 1500, 41), 1);
  place_is(6, 40, 41, 0, 2, "lowest invalid way before the idle one");
  place_is(1, 40, 41, 0, 0, "idle flow kept while an invalid way is free");
  meter(engine, keyed(40, 7, t1, 1500, 41), 1);
  place_is(7, 40, 41, 1, 1, "sub-table 1 with one busy way fewer");
  for (uint32_t tag = 8; tag <= 13; ++tag) meter(engine, keyed(40, tag, t1, 1500, 41), 1);
  expect_equal(engine.busy_ways(0, 40, tat_units(t1)), 5, "set 40 full but for the idle way");
  expect_equal(engine.busy_ways(1, 41, tat_units(t1)), 5, "set 41 five busy ways");
  expect_equal(engine.way(1, 41, 5).valid, 0, "way 5 of set 41 free");
  meter(engine, keyed(40, 14, t1, 1500, 41), 1);
  place_is(14, 40, 41, 0, 0, "tie, no invalid way: lowest idle way");
  expect_equal(engine.find(keyed(40, 1, t1, 64, 41)).has_value(), 0, "idle flow replaced");
  meter(engine, keyed(40, 15, t1, 1500, 41), 1);
  place_is(15, 40, 41, 1, 5, "last way of sub-table 1");

  // All twelve busy: shared pair, and a flow with one free set still gets a way
  const Extended full = meter(engine, keyed(40, 16, t1, 100, 41), 1);
  expect_equal(full.shared, 1, "thirteenth busy flow shared");
  expect_equal(engine.find(keyed(40, 16, t1, 64, 41)).has_value(), 0, "shared flow holds no way");
  const Extended own = meter(engine, keyed(40, 17, t1, 100, 42), 1);
  expect_equal(own.shared, 0, "free second set");
  place_is(17, 40, 42, 1, 0, "inserted beside the full set");
  const Extended returning = meter(engine, keyed(40, 1, t1 + 1, 100, 41), 1);
  expect_equal(returning.shared, 1, "replaced flow now shared");

  // Both sets idle: sub-table 0, lowest idle way
  const uint64_t t2 = t1 + 20000;
  meter(engine, keyed(40, 18, t2, 100, 41), 1);
  place_is(18, 40, 41, 0, 0, "every way idle: way 0 of sub-table 0");
  meter(engine, keyed(40, 19, t2, 100, 41), 1);
  place_is(19, 40, 41, 1, 0, "then way 0 of sub-table 1");

  // A scrub pass invalidates idle ways at least the largest tolerance behind t_ref
  Engine scrubbed;
  set_profile(scrubbed, 0, byte_time(32768, 12), 0);
  set_profile(scrubbed, 1, byte_time(32768, 12), 500);
  set_class(scrubbed, 1, policer(0, false));
  meter(scrubbed, keyed(90, 1, kT0, 100, 91), 1);   // TAT kT0 + 800
  meter(scrubbed, keyed(90, 2, kT0, 1500, 91), 1);  // TAT kT0 + 12000
  scrubbed.scrub_pass(kT0 + 1299);
  expect_equal(scrubbed.way(0, 90, 0).valid, 1, "within the largest tolerance");
  scrubbed.scrub_pass(kT0 + 1300);
  expect_equal(scrubbed.way(0, 90, 0).valid, 0, "the largest tolerance behind t_ref");
  expect_equal(scrubbed.way(1, 91, 0).valid, 1, "debt kept");
  meter(scrubbed, keyed(90, 2, kT0 + 1400, 100, 91), 1);
  const std::optional<Place> kept = scrubbed.find(keyed(90, 2, kT0, 64, 91));
  expect_equal(kept && kept->sub_table == 1 && kept->way == 0, 1, "hit kept after a scrub of its neighbour");

  // A tag held in both candidate sets (keys colliding in one set and the tag) hits sub-table 0
  Engine collide;
  set_profile(collide, 0, byte_time(32768, 12), 0);
  set_class(collide, 1, policer(0, false));
  meter(collide, keyed(70, 99, kT0, 1500, 71), 1);   // busy way in set 70
  meter(collide, keyed(70, 5, kT0, 100, 72), 1);     // sub-table 1, set 72
  meter(collide, keyed(73, 5, kT0, 1500, 72), 1);    // hits set 72
  meter(collide, keyed(74, 6, kT0, 100, 75), 1);
  expect_equal(collide.way(1, 72, 0).tag, 5, "one entry for keys colliding in set 72");
  meter(collide, keyed(76, 5, kT0, 100, 72), 1);
  meter(collide, keyed(80, 5, kT0, 1500, 81), 1);    // own entry, sub-table 0
  meter(collide, keyed(80, 5, kT0, 100, 72), 1);
  const std::optional<Place> twice = collide.find(keyed(80, 5, kT0, 64, 72));
  expect_equal(twice && twice->sub_table == 0 && twice->set == 80, 1, "sub-table 0 first");
}

// S8: AN IDLE WAY WITH THE TAG IS NOT A HIT
void test_idle_tag() {
  section("an idle way with the tag counts as idle, and a scrub changes no outcome");
  Engine engine;
  set_profile(engine, 0, byte_time(32768, 12), 0);  // 100 bytes 800 ns, 1500 bytes 12 us
  set_class(engine, 1, policer(0, false));
  auto place_of = [&](uint16_t set, uint32_t tag, uint64_t now, uint16_t other) {
    return engine.find(keyed(set, tag, now, 64, other));
  };

  // Flow 1 in set 40 goes idle while sets 40 and 41 fill with debt
  meter(engine, keyed(50, 20, kT0, 1500, 41), 1);
  meter(engine, keyed(50, 21, kT0, 1500, 41), 1);  // set 41
  meter(engine, keyed(40, 1, kT0, 100, 41), 1);    // way 0 of set 40
  meter(engine, keyed(40, 2, kT0, 1500, 41), 1);   // tie, set 40
  meter(engine, keyed(40, 3, kT0, 1500, 41), 1);   // set 41
  meter(engine, keyed(40, 4, kT0, 1500, 41), 1);   // tie, set 40
  const uint64_t t1 = kT0 + 1000;
  meter(engine, keyed(40, 6, t1, 1500, 41), 1);    // tie, set 40 way 3
  expect_equal(engine.way(0, 40, 0).tag, 1, "idle way of flow 1 in set 40");
  expect_equal(place_of(40, 1, t1, 41).has_value(), 0, "idle way is no hit");

  // Set 40 has three busy ways and set 41 two, so flow 1 moves
  const uint64_t started = engine.contexts_started();
  const Extended moved = meter(engine, keyed(40, 1, t1 + 1, 100, 41), 1);
  expect_equal(unsigned(moved.colour), 0, "idle flow starts new");
  expect_equal(engine.contexts_started(), started + 1, "a context is started");
  const std::optional<Place> now_in = place_of(40, 1, t1 + 1, 41);
  expect_equal(now_in && now_in->sub_table == 1 && now_in->way == 2, 1, "inserted by the busy counts");
  expect_equal(engine.way(0, 40, 0).valid && engine.way(0, 40, 0).tag == 1, 1, "idle way left beside it");

  // Idle in both sets: its own idle way of the chosen set before an invalid way
  const uint64_t t2 = t1 + 2000;
  meter(engine, keyed(40, 1, t2, 100, 41), 1);
  const std::optional<Place> own = place_of(40, 1, t2, 41);
  expect_equal(own && own->sub_table == 1 && own->way == 2, 1, "own idle way taken again");
  expect_equal(engine.way(1, 41, 3).valid, 0, "invalid way left free");

  // Keys 84/85 and 86/85 share set 85 and the tag. The idle way in set 84 is
  // no hit, so the packet meets the debt in set 85 with or without a scrub.
  Engine twin;
  set_profile(twin, 0, byte_time(32768, 12), 0);
  set_class(twin, 1, policer(0, false));
  meter(twin, keyed(84, 7, kT0, 100, 85), 1);     // set 84, idle from kT0 + 800
  meter(twin, keyed(86, 30, kT0, 1500, 87), 1);   // set 86 busy
  meter(twin, keyed(86, 7, kT0, 1500, 85), 1);    // set 85, 12 us of debt
  Engine scrubbed = twin;
  scrubbed.scrub_pass(t1);
  expect_equal(twin.way(0, 84, 0).valid, 1, "unscrubbed idle way kept");
  expect_equal(scrubbed.way(0, 84, 0).valid, 0, "scrub clears the idle way");
  const Extended kept = meter(twin, keyed(84, 7, t1, 100, 85), 1);
  const Extended cleared = meter(scrubbed, keyed(84, 7, t1, 100, 85), 1);
  expect_equal(unsigned(kept.colour), 2, "meets the debt of set 85");
  expect_equal(unsigned(cleared.colour), unsigned(kept.colour), "same colour after a scrub");
  expect_equal(cleared.shared, kept.shared, "same shared flag after a scrub");
}

// E6: NOT KEYED ON A POLICED CLASS
void test_not_keyed() {
  section("not-keyed packets on a policed class");
  Engine engine;
  set_profile(engine, 0, byte_time(64000, 21), 0);  // 1 Mb/s
  set_class(engine, 4, policer(0, true));
  const Extended first = meter(engine, unkeyed(kT0, 1500), 4);
  expect_equal(first.not_keyed, 1, "not-keyed flag");
  expect_equal(first.shared, 1, "shared flag");
  expect_equal(unsigned(first.colour), 0, "first conforms");
  for (unsigned i = 1; i < 5; ++i) {
    const Extended e = meter(engine, unkeyed(kT0 + 100ull * i, 1500), 4, i);
    expect_equal(e.drop, 1, "not-keyed flood dropped " + std::to_string(i));
  }
  // Another class has its own pair
  set_class(engine, 6, policer(0, true));
  const Extended other = meter(engine, unkeyed(kT0 + 600, 1500), 6);
  expect_equal(unsigned(other.colour), 0, "pair of class 6 is separate");
  expect_equal(engine.counter(kShared), 6, "SHARED");
  expect_equal(engine.counter(kDropRed), 4, "DROP_RED");

  // Frames: non-IP, IPv6 without KEY_V6, IPv4 with KEY_V6
  FlowId flow;
  expect_equal(make_record(non_ip_frame(64), 0, 0, 0).keyed, 0, "non-IP");
  expect_equal(make_record(ipv6_frame(flow, 128), 0, 0, 0).keyed, 0, "IPv6 under KEY_V6 0");
  expect_equal(make_record(ipv6_frame(flow, 128), 0, 2, 0).keyed, 1, "IPv6 under KEY_V6 1");
  expect_equal(make_record(ipv4_frame(flow, 128), 0, 2, 0).keyed, 0, "IPv4 under KEY_V6 1");
  expect_equal(make_record(ipv4_frame(flow, 128), 0, 0, 0).keyed, 1, "IPv4 under KEY_V6 0");
}

// E3: UNMETERED, THEN A PACING CLASS
void test_unmetered_then_pacer() {
  section("class without profile, then a pacing class on one flow");
  Engine engine;
  set_profile(engine, 0, byte_time(32768, 12), 1000000);  // 1 Gb/s pacer
  set_class(engine, 1, pacer(0));
  // Another flow of the set builds a backlog first
  for (unsigned i = 0; i < 20; ++i) meter(engine, keyed(300, 0xAAA, kT0, 1500), 1);
  const Extended none = meter(engine, keyed(300, 0xBBB, kT0 + 10, 1500), 0);
  expect_equal(none.a_applied + none.b_applied + none.pacer + none.shared, 0, "unmetered flags");
  expect_equal(unsigned(none.colour), 0, "unmetered is green");
  expect_equal(engine.find(keyed(300, 0xBBB, kT0, 64)).has_value(), 0, "unmetered packet inserts nothing");
  const Extended paced = meter(engine, keyed(300, 0xBBB, kT0 + 20, 1500), 1);
  expect_equal(paced.delay, 0, "new flow starts without backlog");
  expect_equal(engine.way(1, 0, 0).tat_b, tat_units(kT0 + 20 + 12000), "new flow TAT, in sub-table 1");
  expect_equal(engine.counter(kUnmetered), 1, "UNMETERED");
}

// RECORDS AND TIME STEPS
void test_records() {
  section("records, length and time steps");
  Engine engine;
  FlowId flow;
  std::vector<uint8_t> big = ipv4_frame(flow, 16384);
  Record record = make_record(big, 0, 0, 5);
  expect_equal(record.length, 16383, "length saturates");
  expect_equal(record.saturated, 1, "saturated flag");
  big.pop_back();
  record = make_record(big, 0, 0, 5);
  expect_equal(record.length, 16383, "16383 bytes");
  expect_equal(record.saturated, 0, "16383 does not saturate");
  expect_equal(record.now, 320, "now in TAT units");
  // Sets and tag from the key's CRCs: CRC-32 bits 10:0 and 21:11, CRC-32C bits 23:0
  const kt::Parsed parsed = kt::parse_frame(ipv4_frame(flow, 64), -1, 0, false, false);
  expect_equal(record.sets[0], parsed.crc32 & 0x7FF, "set of sub-table 0");
  expect_equal(record.sets[1], (parsed.crc32 >> 11) & 0x7FF, "set of sub-table 1");
  expect_equal(record.tag, parsed.crc32c & 0xFFFFFF, "tag");
  expect_equal(record.sets[0] == flow_sets(flow)[0] && record.sets[1] == flow_sets(flow)[1], 1, "flow_sets");
  FlowId classed;
  classed.sport = 0x3456;
  const std::vector<FlowId> pair = flows_in_sets(100, 2000, 14, classed);
  std::vector<uint32_t> tags;
  for (const FlowId &f : pair) {
    expect_equal(flow_sets(f)[0] == 100 && flow_sets(f)[1] == 2000, 1, "solved flow in sets 100 and 2000");
    expect_equal(f.sport >> 12, 3, "solved flow keeps the top of its source port");
    tags.push_back(flow_tag(f));
  }
  std::sort(tags.begin(), tags.end());
  expect_equal(std::unique(tags.begin(), tags.end()) == tags.end(), 1, "solved flows have distinct tags");
  for (const FlowId &f : flows_in_set(1, 77, 3)) expect_equal(flow_sets(f)[1], 77, "flow found for set 77 of sub-table 1");

  // Queued packets meet the old table, later ones a cleared one
  set_profile(engine, 0, byte_time(64000, 21), 0);
  set_class(engine, 2, policer(0, true));
  const uint64_t data = verdict_of(2, 0);
  for (unsigned i = 0; i < 2; ++i) {
    engine.first_beat(kT0 + i);
    engine.last_beat(ipv4_frame(flow, 1000), 0);
  }
  engine.first_beat(kT0 + 2);
  engine.time_step(false);  // the third frame started before the step
  engine.last_beat(ipv4_frame(flow, 1000), 0);
  engine.first_beat(kT0 - 500000);
  engine.last_beat(ipv4_frame(flow, 1000), 0);
  const unsigned want[4] = {0, 2, 2, 0};
  for (unsigned i = 0; i < 4; ++i) {
    const std::optional<Extended> e = engine.verdict(data);
    expect_equal(e.has_value(), 1, "record waiting");
    if (e) expect_equal(unsigned(e->colour), want[i], "time step packet " + std::to_string(i));
  }
  expect_equal(engine.verdict(data).has_value(), 0, "no record left");
  expect_equal(engine.counter(kTimeSteps), 1, "TIME_STEPS");

  // CTRL sampled at the first beat
  Engine ctrl;
  ctrl.first_beat(kT0);
  ctrl.apb_write(kRegCtrl, 2, 0xF, 0);
  ctrl.last_beat(ipv4_frame(flow, 100), 0);
  expect_equal(ctrl.verdict(0)->not_keyed, 0, "old KEY_V6 keys IPv4");
  ctrl.first_beat(kT0);
  ctrl.last_beat(ipv4_frame(flow, 100), 0);
  expect_equal(ctrl.verdict(0)->not_keyed, 1, "new KEY_V6");
  expect_equal(ctrl.counter(kNotKeyed), 1, "NOT_KEYED");
}

// EXTENDED VERDICT LAYOUT
void test_layout() {
  section("extended verdict layout");
  Extended e;
  e.verdict = 0x0123456789ABCDEFull;
  e.colour = Colour::red;
  e.drop = true;
  e.cause = Cause::pace;
  e.pacer = true;
  e.delay = 0x3FFFFFFF;
  e.length = 16383;
  const std::array<uint64_t, 2> words = e.pack();
  expect_equal(words[0], 0x0123456789ABCDEFull, "bits 63:0");
  // bits 65:64 = 2, 66 = 1, 68:67 = 2, 71 = 1, 104:75 all ones, 118:105 all ones
  const uint64_t want = 2 | 1u << 2 | 2u << 3 | 1u << 7 | 0x3FFFFFFFull << 11 | 0x3FFFull << 41;
  expect_equal(words[1], want, "bits 127:64");
  expect_equal(words[1] >> 55, 0, "reserved zero");
}


// RANDOM TRAFFIC INVARIANTS
void test_invariants() {
  section("random traffic: one busy way per flow, one way per set, TATs in range");
  Engine engine;
  std::mt19937_64 rng(7);
  for (unsigned p = 0; p < kProfiles; ++p) set_profile(engine, p, byte_time(1000 + rng() % 60000, rng() % 22), rng() % 100000);
  for (unsigned c = 0; c < kClasses; ++c) set_class(engine, c, ClassEntry::from_word(uint32_t(rng())));
  // 60 flows over sets 0 to 3 of each sub-table, each flow its own tag
  auto flow = [](unsigned f, uint64_t now, unsigned length) { return keyed(uint16_t(f % 4), f, now, length, uint16_t(f / 4 % 4)); };
  uint64_t now = kT0;
  unsigned bad_ways = 0, bad_sets = 0, bad_range = 0, shared = 0, idle_twins = 0;
  for (unsigned i = 0; i < 200000; ++i) {
    now += rng() % 200;
    const unsigned f = rng() % 60;
    const Extended e = meter(engine, rng() % 16 ? flow(f, now, 60 + rng() % 9000) : unkeyed(now, 64), rng() % 16, i);
    shared += e.shared && !e.not_keyed;
    // Any other way with the flow's tag is idle, so it meets a packet as an empty way
    unsigned held = 0, busy = 0;
    for (unsigned sub = 0; sub < kSubTables; ++sub) {
      unsigned in_set = 0;
      for (unsigned w = 0; w < kWays; ++w) {
        const Context &a = engine.way(sub, sub ? f / 4 % 4 : f % 4, w);
        const bool own = a.valid && a.tag == f;
        in_set += own;
        busy += own && (int64_t(a.tat_a - tat_units(now)) > 0 || int64_t(a.tat_b - tat_units(now)) > 0);
        const int64_t ahead = int64_t(std::max(a.tat_a, a.tat_b) - tat_units(now));
        bad_range += a.valid && ahead >= (int64_t(1) << 44);
      }
      held += in_set;
      bad_sets += in_set > 1;
    }
    bad_ways += busy > 1;
    idle_twins += held > 1;
  }
  expect_equal(bad_ways, 0, "flows holding two busy ways of their candidate sets");
  expect_equal(bad_sets, 0, "flows holding two ways of one set");
  expect_equal(idle_twins > 0, 1, "flows holding an idle way beside their way");
  expect_equal(bad_range, 0, "TATs 2^38 ns or more ahead of now");
  expect_equal(shared > 0, 1, "some keyed packets found their candidate sets full");
}

}  // namespace

int main() {
  test_increment();
  test_range();
  test_registers();
  test_one_megabit();
  test_two_rate();
  test_pacer();
  test_red_through_pacer();
  test_shared_pair();
  test_two_choice();
  test_idle_tag();
  test_not_keyed();
  test_unmetered_then_pacer();
  test_records();
  test_layout();
  test_invariants();
  std::printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
