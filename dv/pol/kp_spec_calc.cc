#include "kp_spec_calc.h"

#include <cstdio>

namespace kp_spec {

namespace {

uint32_t crc_reflected(const uint8_t *data, size_t size, uint32_t polynomial) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < size; ++i) {
    crc ^= data[i];
    for (unsigned bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ ((crc & 1) ? polynomial : 0);
  }
  return crc ^ 0xFFFFFFFFu;
}

unsigned be16(const std::vector<uint8_t> &bytes, size_t at) { return unsigned(bytes[at]) << 8 | bytes[at + 1]; }

}  // namespace

// ARITHMETIC
uint32_t crc32(const uint8_t *data, size_t size) { return crc_reflected(data, size, 0xEDB88320u); }
uint32_t crc32c(const uint8_t *data, size_t size) { return crc_reflected(data, size, 0x82F63B78u); }

uint64_t increment(unsigned length, uint32_t byte_time_word) {
  const unsigned __int128 mantissa = byte_time_word & 0xFFFF;
  const unsigned exponent = (byte_time_word >> 16) & 0x1F;
  const unsigned __int128 product = (unsigned __int128)length * mantissa << exponent;
  return uint64_t((product + (1u << 17)) >> 18);
}

bool profile_ok(uint32_t byte_time_word, uint32_t tolerance) {
  const unsigned __int128 mantissa = byte_time_word & 0xFFFF;
  const unsigned exponent = (byte_time_word >> 16) & 0x1F;
  const unsigned __int128 sum = ((unsigned __int128)16383 * mantissa << exponent) +
                                ((unsigned __int128)(tolerance & 0x3FFFFFFF) << 24);
  return sum < ((unsigned __int128)1 << 56);
}

uint64_t tat_of(uint64_t time_ns) { return ((time_ns & ((uint64_t(1) << 40) - 1)) << 6) & kTatMask; }

int64_t diff(uint64_t x, uint64_t y) {
  const uint64_t raw = (x - y) & kTatMask;
  return raw >> 45 ? int64_t(raw) - (int64_t(1) << 46) : int64_t(raw);
}

uint64_t later(uint64_t x, uint64_t y) { return diff(x, y) > 0 ? x : y; }

// PARSING
Key key_of(const std::vector<uint8_t> &bytes, uint8_t port, uint32_t ctrl) {
  Key key;
  const size_t size = bytes.size();
  size_t at = 12;
  if (size < at + 2) return key;
  unsigned type = be16(bytes, at);
  for (unsigned tags = 0; tags < 2 && (type == 0x8100 || type == 0x88A8); ++tags) {
    at += 4;
    if (size < at + 2) return key;
    type = be16(bytes, at);
  }
  at += 2;

  // IP header of the key version only
  const bool v6 = (ctrl >> 1) & 1;
  std::array<uint8_t, 38> text{};
  text[0] = (ctrl & 1) ? (port & 3) : 0;
  unsigned protocol = 0;
  size_t l4 = 0;
  bool has_l4 = false;
  if (type == 0x0800 && !v6) {
    if (size < at + 20 || bytes[at] >> 4 != 4 || (bytes[at] & 0xF) < 5) return key;
    const size_t header = size_t(bytes[at] & 0xF) * 4;
    if (size < at + header) return key;
    protocol = bytes[at + 9];
    const bool later_fragment = (be16(bytes, at + 6) & 0x1FFF) != 0;
    for (unsigned i = 0; i < 4; ++i) {
      text[14 + i] = bytes[at + 12 + i];
      text[30 + i] = bytes[at + 16 + i];
    }
    l4 = at + header;
    has_l4 = !later_fragment && (protocol == 6 || protocol == 17);
  } else if (type == 0x86DD && v6) {
    if (size < at + 40 || bytes[at] >> 4 != 6) return key;
    protocol = bytes[at + 6];
    for (unsigned i = 0; i < 16; ++i) {
      text[2 + i] = bytes[at + 8 + i];
      text[18 + i] = bytes[at + 24 + i];
    }
    l4 = at + 40;
    has_l4 = protocol == 6 || protocol == 17;
  } else {
    return key;
  }
  text[1] = uint8_t(protocol);

  // L4 ports
  if (has_l4) {
    if (protocol == 6) {
      if (size < l4 + 20 || (bytes[l4 + 12] >> 4) < 5) return key;
      if (size < l4 + size_t(bytes[l4 + 12] >> 4) * 4) return key;
    } else if (size < l4 + 8) {
      return key;
    }
    for (unsigned i = 0; i < 4; ++i) text[34 + i] = bytes[l4 + i];
  }

  key.keyed = true;
  const uint32_t hash = crc32(text.data(), text.size());
  key.sets = {uint16_t(hash & 0x7FF), uint16_t((hash >> 11) & 0x7FF)};
  key.tag = crc32c(text.data(), text.size()) & 0xFFFFFF;
  return key;
}

namespace {

// Solves for a change of the 96 address and port bits of a key with the given
// effect on CRC-32 bits 21:0 (under set_mask) and on the tag bits under
// tag_mask. Null-space rows picked by `variant` are added, so variants give
// different keys with the same constrained bits.
bool solve_change(uint32_t set_mask, uint32_t set_change, uint32_t tag_mask, uint64_t variant,
                  std::array<uint8_t, 38> &change) {
  static const unsigned positions[12] = {14, 15, 16, 17, 30, 31, 32, 33, 34, 35, 36, 37};
  const std::array<uint8_t, 38> zero{};
  const uint32_t set_zero = crc32(zero.data(), zero.size());
  const uint32_t tag_zero = crc32c(zero.data(), zero.size());

  // Each of the 96 bits as a 46-bit effect, reduced against the basis so far
  struct Row {
    uint64_t effect = 0;
    std::array<uint64_t, 2> bits{};
  };
  std::array<Row, 46> basis{};
  std::array<bool, 46> used{};
  auto reduce = [&](Row &row) {
    for (int b = 45; b >= 0; --b)
      if (((row.effect >> b) & 1) && used[b]) {
        row.effect ^= basis[b].effect;
        row.bits[0] ^= basis[b].bits[0];
        row.bits[1] ^= basis[b].bits[1];
      }
  };
  std::vector<Row> null_rows;
  for (unsigned i = 0; i < 96; ++i) {
    std::array<uint8_t, 38> text{};
    text[positions[i / 8]] = uint8_t(1u << (i % 8));
    Row row;
    row.effect = uint64_t((crc32(text.data(), text.size()) ^ set_zero) & set_mask & 0x3FFFFF) |
                 uint64_t((crc32c(text.data(), text.size()) ^ tag_zero) & tag_mask & 0xFFFFFF) << 22;
    row.bits[i / 64] = uint64_t(1) << (i % 64);
    reduce(row);
    if (!row.effect) {
      null_rows.push_back(row);
      continue;
    }
    int top = 45;
    while (!((row.effect >> top) & 1)) --top;
    basis[top] = row;
    used[top] = true;
  }

  Row target;
  target.effect = set_change & set_mask & 0x3FFFFF;
  reduce(target);
  if (target.effect) return false;
  uint64_t draw = variant * 0x9E3779B97F4A7C15ull + 1;
  for (const Row &row : null_rows) {
    draw ^= draw << 13;
    draw ^= draw >> 7;
    draw ^= draw << 17;
    if (variant && (draw & 1)) {
      target.bits[0] ^= row.bits[0];
      target.bits[1] ^= row.bits[1];
    }
  }
  if (!target.bits[0] && !target.bits[1]) {
    if (null_rows.empty()) return false;
    target = null_rows.front();
  }
  change.fill(0);
  for (unsigned i = 0; i < 96; ++i)
    if ((target.bits[i / 64] >> (i % 64)) & 1) change[positions[i / 8]] ^= uint8_t(1u << (i % 8));
  return true;
}

}  // namespace

bool key_change(uint32_t set_mask, uint32_t set_change, std::array<uint8_t, 38> &change) {
  return solve_change(set_mask, set_change, 0xFFFFFF, 0, change);
}

bool set_change(uint32_t set_mask, uint32_t set_change, uint64_t variant, std::array<uint8_t, 38> &change) {
  return solve_change(set_mask, set_change, 0, variant, change);
}

// OUTCOME
std::array<uint64_t, 2> Outcome::words() const {
  uint64_t high = uint64_t(colour & 3) | uint64_t(drop) << 2 | uint64_t(cause & 3) << 3 | uint64_t(a_applied) << 5 |
                  uint64_t(b_applied) << 6 | uint64_t(pacer) << 7 | uint64_t(shared) << 8 |
                  uint64_t(not_keyed) << 9 | uint64_t(length_saturated) << 10 |
                  uint64_t(delay & 0x3FFFFFFF) << 11 | uint64_t(length & 0x3FFF) << 41;
  return {verdict, high};
}

std::string Outcome::text() const {
  char line[200];
  std::snprintf(line, sizeof line, "colour %u drop %d cause %u A %d B %d pacer %d shared %d not-keyed %d sat %d delay %u length %u",
                colour, drop, cause, a_applied, b_applied, pacer, shared, not_keyed, length_saturated, delay, length);
  return line;
}

// SERIAL METERING
Serial::Serial() : table_(2 * kSetsPerTable * kWaysPerSet) {}

void Serial::set_profile(unsigned index, uint32_t byte_time_word, uint32_t tolerance) {
  byte_times_[index & 15] = byte_time_word & 0x1FFFFF;
  tolerances_[index & 15] = tolerance & 0x3FFFFFFF;
}

void Serial::clear() {
  for (Context &context : table_) context.valid = false;
  for (Context &context : shared_) context.valid = false;
}

Outcome Serial::meter(const std::vector<uint8_t> &bytes, uint8_t port, uint64_t verdict, uint64_t time_ns,
                      bool keep_fault) {
  Outcome out;
  const unsigned cls = unsigned(verdict >> 13) & 15;
  const uint32_t entry = classes_[cls];
  const unsigned a_profile = entry & 15, b_profile = (entry >> 5) & 15;
  const bool a_en = (entry >> 4) & 1, b_en = (entry >> 9) & 1;
  const bool pacing = b_en && ((entry >> 10) & 1);
  const bool red_drop = (entry >> 11) & 1;
  const Key key = keep_fault ? Key{} : key_of(bytes, port, ctrl_);

  out.verdict = verdict;
  out.length = bytes.size() > 16383 ? 16383 : unsigned(bytes.size());
  out.length_saturated = bytes.size() > 16383;
  out.not_keyed = !key.keyed;
  counts_.not_keyed += out.not_keyed;
  counts_.len_sat += out.length_saturated;
  counts_.pvd_out += 1;

  if (!a_en && !b_en) {
    counts_.unmetered += 1;
    counts_.packets[green] += 1;
    counts_.bytes[green] += out.length;
    return out;
  }
  out.a_applied = a_en;
  out.b_applied = b_en;
  out.pacer = pacing;

  // Lookup
  const uint64_t now = tat_of(time_ns);
  Context *context = nullptr;
  bool fresh = false;
  if (key.keyed) {
    Context *sets[2] = {&table_[size_t(key.sets[0]) * kWaysPerSet],
                        &table_[(kSetsPerTable + size_t(key.sets[1])) * kWaysPerSet]};
    auto idle = [&](const Context &way) { return diff(way.tat_a, now) <= 0 && diff(way.tat_b, now) <= 0; };
    // A hit is a busy way with the tag, and an idle one counts as idle
    for (unsigned t = 0; t < 2 && !context; ++t)
      for (unsigned w = 0; w < kWaysPerSet && !context; ++w)
        if (sets[t][w].valid && sets[t][w].tag == key.tag && !idle(sets[t][w])) context = &sets[t][w];
    unsigned busy[2] = {0, 0};
    for (unsigned t = 0; t < 2; ++t)
      for (unsigned w = 0; w < kWaysPerSet; ++w) busy[t] += sets[t][w].valid && !idle(sets[t][w]);
    Context *ways = sets[busy[1] < busy[0] ? 1 : 0];
    for (unsigned w = 0; w < kWaysPerSet && !context; ++w)
      if (ways[w].valid && ways[w].tag == key.tag) context = &ways[w], fresh = true;
    for (unsigned w = 0; w < kWaysPerSet && !context; ++w)
      if (!ways[w].valid) context = &ways[w], fresh = true;
    for (unsigned w = 0; w < kWaysPerSet && !context; ++w)
      if (idle(ways[w])) context = &ways[w], fresh = true;
  }
  if (!context) {
    context = &shared_[cls];
    out.shared = true;
    fresh = !context->valid;
  }
  if (fresh) {
    context->tat_a = now;
    context->tat_b = now;
    context->tag = key.tag;
  }
  context->valid = true;
  counts_.shared += out.shared;

  // Colour
  const bool b_policer = b_en && !pacing;
  const bool a_conforms = diff(context->tat_a, now) <= int64_t(tolerances_[a_profile]) * 64;
  const bool b_conforms = diff(context->tat_b, now) <= int64_t(tolerances_[b_profile]) * 64;
  if (a_en && b_policer)
    out.colour = !b_conforms ? red : !a_conforms ? yellow : green;
  else if (a_en)
    out.colour = a_conforms ? green : red;
  else if (b_policer)
    out.colour = b_conforms ? green : red;
  if (out.colour == red && red_drop) {
    out.drop = true;
    out.cause = cause_red;
  }

  // Pacer
  uint64_t tat_a = later(context->tat_a, now), tat_b = later(context->tat_b, now);
  if (pacing && !out.drop) {
    const int64_t ahead = diff(tat_b, now);
    if (ahead > int64_t(tolerances_[b_profile]) * 64) {
      out.drop = true;
      out.cause = cause_pace;
    } else {
      out.delay = uint32_t(ahead >> 6);
      tat_b = (tat_b + increment(out.length, byte_times_[b_profile])) & kTatMask;
    }
  }

  // Policer updates
  if (!out.drop) {
    if (a_en && out.colour == green) tat_a = (tat_a + increment(out.length, byte_times_[a_profile])) & kTatMask;
    if (b_policer && out.colour != red) tat_b = (tat_b + increment(out.length, byte_times_[b_profile])) & kTatMask;
  }
  context->tat_a = tat_a;
  context->tat_b = tat_b;

  counts_.packets[out.colour] += 1;
  counts_.bytes[out.colour] += out.length;
  counts_.drop_red += out.cause == cause_red;
  counts_.drop_pace += out.cause == cause_pace;
  return out;
}

}  // namespace kp_spec
