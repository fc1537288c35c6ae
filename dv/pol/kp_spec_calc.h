#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace kp_spec {

// ARITHMETIC
constexpr uint64_t kTatMask = (uint64_t(1) << 46) - 1;

uint32_t crc32(const uint8_t *data, size_t size);
uint32_t crc32c(const uint8_t *data, size_t size);
uint64_t increment(unsigned length, uint32_t byte_time_word);
bool profile_ok(uint32_t byte_time_word, uint32_t tolerance);
uint64_t tat_of(uint64_t time_ns);          // (time mod 2^40) * 64
int64_t diff(uint64_t x, uint64_t y);        // signed 46-bit x - y
uint64_t later(uint64_t x, uint64_t y);      // max() of the metering rules

// PARSING
// Two sub-tables of 2,048 sets x 6 ways
constexpr unsigned kSetsPerTable = 2048;
constexpr unsigned kWaysPerSet = 6;

struct Key {
  bool keyed = false;
  std::array<uint16_t, 2> sets{};  // CRC-32 bits 10:0 and 21:11
  uint32_t tag = 0;
};

// Frame bytes up to the last kept lane, TUSER of the first beat, CTRL
Key key_of(const std::vector<uint8_t> &bytes, uint8_t port, uint32_t ctrl);

// A change of the IPv4 addresses and ports of a key (bytes 14-17, 30-33 and
// 34-37) that changes the CRC-32 bits 21:0 in set_mask by set_change and no
// tag bit. False when there is none.
bool key_change(uint32_t set_mask, uint32_t set_change, std::array<uint8_t, 38> &change);

// The same with the tag left free. Each variant gives another change, so
// keys with the same set bits and, mostly, different tags.
bool set_change(uint32_t set_mask, uint32_t set_change, uint64_t variant, std::array<uint8_t, 38> &change);

// SERIAL METERING
enum Colour : unsigned { green = 0, yellow = 1, red = 2 };
enum Cause : unsigned { none = 0, cause_red = 1, cause_pace = 2 };

struct Outcome {
  uint64_t verdict = 0;
  unsigned colour = green;
  bool drop = false;
  unsigned cause = none;
  bool a_applied = false;
  bool b_applied = false;
  bool pacer = false;
  bool shared = false;
  bool not_keyed = false;
  bool length_saturated = false;
  uint32_t delay = 0;
  unsigned length = 0;

  std::array<uint64_t, 2> words() const;
  std::string text() const;
};

struct Context {
  bool valid = false;
  uint32_t tag = 0;
  uint64_t tat_a = 0;
  uint64_t tat_b = 0;
};

struct Counts {
  std::array<uint64_t, 3> packets{};
  std::array<uint64_t, 3> bytes{};
  uint64_t drop_red = 0;
  uint64_t drop_pace = 0;
  uint64_t shared = 0;
  uint64_t unmetered = 0;
  uint64_t not_keyed = 0;
  uint64_t len_sat = 0;
  uint64_t pvd_out = 0;
};

class Serial {
 public:
  Serial();

  void set_ctrl(uint32_t word) { ctrl_ = word & 3; }
  void set_class(unsigned cls, uint32_t word) { classes_[cls & 15] = word & 0xFFF; }
  void set_profile(unsigned index, uint32_t byte_time_word, uint32_t tolerance);
  void clear();

  // Meters one packet whose first beat came at time_ns. keep_fault marks a
  // keep fault at or before the record, which leaves the frame not keyed.
  Outcome meter(const std::vector<uint8_t> &bytes, uint8_t port, uint64_t verdict, uint64_t time_ns,
                bool keep_fault = false);

  const Counts &counts() const { return counts_; }
  const Context &way(unsigned sub_table, unsigned set, unsigned index) const {
    return table_[(sub_table * kSetsPerTable + set) * kWaysPerSet + index];
  }
  const Context &pair(unsigned cls) const { return shared_[cls]; }

 private:
  uint32_t ctrl_ = 0;
  std::array<uint32_t, 16> classes_{};
  std::array<uint32_t, 16> byte_times_{};
  std::array<uint32_t, 16> tolerances_{};
  std::vector<Context> table_;
  std::array<Context, 16> shared_{};
  Counts counts_;
};

}  // namespace kp_spec
