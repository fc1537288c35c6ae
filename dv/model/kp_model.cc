#include "kp_model.h"

#include <algorithm>
#include <cstdio>

#include "kt_model.h"

namespace kp {

namespace {

int64_t diff(uint64_t x, uint64_t y) { return int64_t(x - y); }
uint64_t later(uint64_t x, uint64_t y) { return diff(x, y) > 0 ? x : y; }

uint64_t bits(uint64_t value, unsigned low, unsigned width) {
  return (value >> low) & ((uint64_t(1) << width) - 1);
}

}  // namespace

// ENCODINGS
uint32_t ClassEntry::word() const {
  return (a_prof & 0xF) | uint32_t(a_en) << 4 | (b_prof & 0xF) << 5 | uint32_t(b_en) << 9 |
         uint32_t(b_pacer) << 10 | uint32_t(red_drop) << 11;
}

ClassEntry ClassEntry::from_word(uint32_t word) {
  ClassEntry entry;
  entry.a_prof = word & 0xF;
  entry.a_en = (word >> 4) & 1;
  entry.b_prof = (word >> 5) & 0xF;
  entry.b_en = (word >> 9) & 1;
  entry.b_pacer = (word >> 10) & 1;
  entry.red_drop = (word >> 11) & 1;
  return entry;
}

uint32_t byte_time(unsigned mantissa, unsigned exponent) {
  return (mantissa & 0xFFFF) | (exponent & 0x1F) << 16;
}

uint64_t increment(unsigned length, uint32_t byte_time_word) {
  const uint64_t mantissa = byte_time_word & 0xFFFF;
  const unsigned exponent = (byte_time_word >> 16) & 0x1F;
  const unsigned __int128 product = (unsigned __int128)length * mantissa << exponent;
  return uint64_t((product + (uint64_t(1) << 17)) >> 18);
}

bool profile_in_range(uint32_t byte_time_word, uint32_t tolerance) {
  const uint64_t mantissa = byte_time_word & 0xFFFF;
  const unsigned exponent = (byte_time_word >> 16) & 0x1F;
  const unsigned __int128 span =
      ((unsigned __int128)kMaxLength * mantissa << exponent) + ((unsigned __int128)tolerance << 24);
  return span < ((unsigned __int128)1 << 56);
}

// EXTENDED VERDICT
std::array<uint64_t, 2> Extended::pack() const {
  uint64_t high = uint64_t(colour) & 3;
  high |= uint64_t(drop) << 2;
  high |= (uint64_t(cause) & 3) << 3;
  high |= uint64_t(a_applied) << 5;
  high |= uint64_t(b_applied) << 6;
  high |= uint64_t(pacer) << 7;
  high |= uint64_t(shared) << 8;
  high |= uint64_t(not_keyed) << 9;
  high |= uint64_t(length_saturated) << 10;
  high |= (uint64_t(delay) & 0x3FFFFFFF) << 11;
  high |= (uint64_t(length) & 0x3FFF) << 41;
  return {verdict, high};
}

Extended Extended::unpack(const std::array<uint64_t, 2> &words) {
  Extended e;
  const uint64_t high = words[1];
  e.verdict = words[0];
  e.colour = Colour(bits(high, 0, 2));
  e.drop = bits(high, 2, 1);
  e.cause = Cause(bits(high, 3, 2));
  e.a_applied = bits(high, 5, 1);
  e.b_applied = bits(high, 6, 1);
  e.pacer = bits(high, 7, 1);
  e.shared = bits(high, 8, 1);
  e.not_keyed = bits(high, 9, 1);
  e.length_saturated = bits(high, 10, 1);
  e.delay = uint32_t(bits(high, 11, 30));
  e.length = unsigned(bits(high, 41, 14));
  return e;
}

std::string Extended::text() const {
  char line[256];
  const std::array<uint64_t, 2> words = pack();
  std::snprintf(line, sizeof line,
                "{vrd %016llx col %u drop %d cause %u A %d B %d pacer %d shared %d nk %d sat %d delay %u "
                "len %u rsvd %llx}",
                (unsigned long long)verdict, unsigned(colour), drop, unsigned(cause), a_applied, b_applied,
                pacer, shared, not_keyed, length_saturated, delay, length,
                (unsigned long long)(words[1] >> 55));
  return line;
}

// RECORDS
Record make_record(const std::vector<uint8_t> &bytes, uint8_t tuser, uint32_t ctrl, uint64_t time_ns,
                   int keep_fault_beat) {
  Record record;
  record.saturated = bytes.size() > kMaxLength;
  record.length = unsigned(std::min<size_t>(bytes.size(), kMaxLength));
  const kt::Parsed parsed = kt::parse_frame(bytes, keep_fault_beat, tuser, ctrl & 1, (ctrl >> 1) & 1);
  record.keyed = parsed.keyed && !parsed.keep_fault_early;
  record.key_open = parsed.keep_fault_unsure;
  if (record.keyed) {
    for (unsigned sub = 0; sub < kSubTables; ++sub)
      record.sets[sub] = uint16_t(bits(parsed.crc32, sub * kSetBits, kSetBits));
    record.tag = parsed.crc32c & 0xFFFFFF;
  }
  record.now = tat_units(time_ns);
  return record;
}

// RESET
void Engine::reset() {
  ctrl_ = 0;
  classes_ = {};
  profiles_ = {};
  shadow_ = {};
  commit_cycle_ = 0;
  max_tol_before_ = 0;
  committed_ = false;
  open_.reset();
  records_.clear();
  next_id_ = 0;
  epoch_ = 0;
  table_epoch_ = 0;
  table_.assign(kContexts, Context{});
  shared_ = {};
  counters_ = {};
  counter_base_ = {};
  counter_open_ = {};
  latch_ = 0;
  latch_known_ = true;
  contexts_started_ = 0;
  context_writes_ = 0;
}

void Engine::clear_table() {
  std::fill(table_.begin(), table_.end(), Context{});
  shared_ = {};
}

void Engine::scrub_pass(uint64_t t_ref_ns) {
  const uint64_t limit = tat_units(t_ref_ns) - (uint64_t(max_tolerance()) << kTatShift);
  auto clear = [&](Context &context) {
    if (context.valid && diff(context.tat_a, limit) <= 0 && diff(context.tat_b, limit) <= 0) context.valid = false;
  };
  for (Context &context : table_) clear(context);
  for (Context &context : shared_) clear(context);
}

// STREAMS
void Engine::first_beat(uint64_t time_ns) { open_ = Open{time_ns, ctrl_, epoch_, false}; }

void Engine::last_beat(const std::vector<uint8_t> &bytes, uint8_t tuser, int keep_fault_beat) {
  if (!open_) return;
  Record record = make_record(bytes, tuser, open_->ctrl, open_->time_ns, keep_fault_beat);
  last_key_open_ = record.key_open;
  record.id = next_id_++;
  record.epoch = open_->epoch;
  record.unsure = open_->unsure;
  open_.reset();
  counters_[kNotKeyed] += !record.keyed;
  counters_[kLenSat] += record.saturated;
  records_.push_back(record);
}

void Engine::time_step(unsigned unsure_frames) {
  if (unsure_frames && open_) {
    open_->unsure = true;
    --unsure_frames;
  }
  for (auto record = records_.rbegin(); unsure_frames && record != records_.rend(); ++record, --unsure_frames)
    record->unsure = true;
  ++epoch_;
  ++counters_[kTimeSteps];
}

void Engine::settle(const Extended &expected, const Extended &observed) {
  const unsigned before = unsigned(expected.colour);
  const unsigned after = unsigned(observed.colour);
  if (before < 3 && after < 3) {
    --counters_[kPktsGreen + before];
    counters_[kBytesGreen + before] -= expected.length;
    ++counters_[kPktsGreen + after];
    counters_[kBytesGreen + after] += expected.length;
  }
  counters_[kDropRed] += (observed.cause == Cause::red) - (expected.cause == Cause::red);
  counters_[kDropPace] += (observed.cause == Cause::pace) - (expected.cause == Cause::pace);
  counters_[kShared] += observed.shared - expected.shared;
}

Snapshot Engine::snapshot(uint64_t verdict_data) const {
  Snapshot snap;
  snap.entry = classes_[(verdict_data >> 13) & 0xF];
  snap.a = profiles_[snap.entry.a_prof];
  snap.b = profiles_[snap.entry.b_prof];
  return snap;
}

std::optional<Extended> Engine::verdict(uint64_t data) {
  if (records_.empty()) return std::nullopt;
  const Record record = records_.front();
  records_.pop_front();
  last_unsure_ = record.unsure;
  if (record.epoch != table_epoch_) {
    clear_table();
    table_epoch_ = record.epoch;
  }
  return meter(record, data, snapshot(data));
}

// LOOKUP
namespace {

bool idle(const Context &context, uint64_t now) {
  return diff(context.tat_a, now) <= 0 && diff(context.tat_b, now) <= 0;
}

}  // namespace

unsigned Engine::busy_ways(unsigned sub_table, unsigned set, uint64_t now) const {
  unsigned busy = 0;
  for (unsigned w = 0; w < kWays; ++w) {
    const Context &context = way(sub_table, set, w);
    busy += context.valid && !idle(context, now);
  }
  return busy;
}

std::optional<Place> Engine::find(const Record &record) const {
  if (!record.keyed) return std::nullopt;
  for (unsigned sub = 0; sub < kSubTables; ++sub)
    for (unsigned w = 0; w < kWays; ++w) {
      const Context &context = way(sub, record.sets[sub], w);
      if (context.valid && context.tag == record.tag && !idle(context, record.now))
        return Place{sub, record.sets[sub], w};
    }
  return std::nullopt;
}

// A hit is a busy way with the tag. One found in both candidate sets (two
// keys that collide in one set and the tag) is taken from sub-table 0. A way
// with the tag that is idle counts as idle, because it meets the packet as
// an empty way does.
Context *Engine::lookup(const Record &record, bool &shared, bool &fresh) {
  shared = false;
  fresh = false;
  if (const std::optional<Place> hit = find(record)) return &table_[scrub_index(hit->sub_table, hit->set, hit->way)];

  // Fewer busy ways, sub-table 0 on a tie
  const unsigned busy0 = busy_ways(0, record.sets[0], record.now);
  const unsigned busy1 = busy_ways(1, record.sets[1], record.now);
  const unsigned chosen = busy1 < busy0 ? 1 : 0;
  if (std::min(busy0, busy1) == kWays) {
    shared = true;
    return nullptr;
  }

  // Own idle way, else lowest invalid way, else lowest idle way
  Context *set = candidate(chosen, record);
  Context *target = nullptr;
  for (unsigned w = 0; w < kWays && !target; ++w)
    if (set[w].valid && set[w].tag == record.tag) target = &set[w];
  for (unsigned w = 0; w < kWays && !target; ++w)
    if (!set[w].valid) target = &set[w];
  for (unsigned w = 0; w < kWays && !target; ++w)
    if (idle(set[w], record.now)) target = &set[w];
  fresh = true;
  target->tag = record.tag;
  return target;
}

// METERING
Extended Engine::meter(const Record &record, uint64_t verdict_data, const Snapshot &snap) {
  Extended out;
  out.verdict = verdict_data;
  out.length = record.length;
  out.length_saturated = record.saturated;
  out.not_keyed = !record.keyed;

  const ClassEntry &entry = snap.entry;
  out.a_applied = entry.a_en;
  out.b_applied = entry.b_en;
  out.pacer = entry.b_en && entry.b_pacer;
  const uint64_t now = record.now;

  if (!entry.a_en && !entry.b_en) {
    ++counters_[kUnmetered];
    ++counters_[kPktsGreen];
    counters_[kBytesGreen] += record.length;
    return out;
  }

  // Context
  const unsigned cls = (verdict_data >> 13) & 0xF;
  bool shared = !record.keyed;
  bool fresh = false;
  Context *context = nullptr;
  if (record.keyed) context = lookup(record, shared, fresh);
  if (shared) {
    context = &shared_[cls];
    fresh = !context->valid;
  }
  if (fresh) {
    context->tat_a = now;
    context->tat_b = now;
    ++contexts_started_;
  }
  out.shared = shared;
  counters_[kShared] += shared;

  // Conformance
  const bool police_a = entry.a_en;
  const bool police_b = entry.b_en && !entry.b_pacer;
  const bool conform_a = diff(context->tat_a, now) <= int64_t(snap.a.tolerance) << kTatShift;
  const bool conform_b = diff(context->tat_b, now) <= int64_t(snap.b.tolerance) << kTatShift;

  // Colour
  if (police_a && police_b)
    out.colour = !conform_b ? Colour::red : (!conform_a ? Colour::yellow : Colour::green);
  else if (police_a)
    out.colour = conform_a ? Colour::green : Colour::red;
  else if (police_b)
    out.colour = conform_b ? Colour::green : Colour::red;
  else
    out.colour = Colour::green;

  if (out.colour == Colour::red && entry.red_drop) {
    out.drop = true;
    out.cause = Cause::red;
  }

  // Pacer
  uint64_t tat_a = context->tat_a;
  uint64_t tat_b = context->tat_b;
  bool changed_a = false;
  bool changed_b = false;
  if (!out.drop && out.pacer) {
    const uint64_t release = later(tat_b, now);
    const int64_t wait = diff(release, now);
    if (wait > int64_t(snap.b.tolerance) << kTatShift) {
      out.drop = true;
      out.cause = Cause::pace;
    } else {
      out.delay = uint32_t(uint64_t(wait) >> kTatShift);
      tat_b = release + increment(record.length, snap.b.byte_time);
      changed_b = true;
    }
  }

  // Policer updates
  if (!out.drop) {
    const bool update_a = police_a && out.colour == Colour::green;
    const bool update_b = police_b && out.colour != Colour::red;
    if (update_a) {
      tat_a = later(tat_a, now) + increment(record.length, snap.a.byte_time);
      changed_a = true;
    }
    if (update_b) {
      tat_b = later(tat_b, now) + increment(record.length, snap.b.byte_time);
      changed_b = true;
    }
  }

  // Write back
  ++context_writes_;
  context->valid = true;
  context->tat_a = changed_a ? tat_a : later(tat_a, now);
  context->tat_b = changed_b ? tat_b : later(tat_b, now);

  // Counters
  const unsigned colour = unsigned(out.colour);
  ++counters_[kPktsGreen + colour];
  counters_[kBytesGreen + colour] += record.length;
  counters_[kDropRed] += out.cause == Cause::red;
  counters_[kDropPace] += out.cause == Cause::pace;
  return out;
}

// REGISTERS
bool Engine::mapped(uint16_t addr) {
  if (addr & 3) return false;
  if (addr <= kRegMaxTol) return true;
  if (addr >= kRegClass && addr < kRegProfT) return true;
  if (addr >= kRegProfT && addr < 0x100) return true;
  return addr >= kRegPktsGreen && addr < kRegPktsGreen + kCounterStride * kCounters;
}

bool Engine::read_only(uint16_t addr) {
  return addr == kRegId || addr == kRegStatus || addr == kRegMaxTol;
}

uint32_t Engine::max_tolerance() const {
  uint32_t largest = 0;
  for (const Profile &profile : profiles_) largest = std::max(largest, profile.tolerance);
  return largest;
}

ApbAnswer Engine::apb_read(uint16_t addr, uint64_t cycle, bool counters_settled) {
  ApbAnswer answer;
  if (!mapped(addr)) {
    answer.slverr = true;
    answer.mask = 0;
    return answer;
  }
  if (addr == kRegId) {
    answer.data = kIdValue;
  } else if (addr == kRegCtrl) {
    answer.data = ctrl_;
  } else if (addr == kRegStatus) {
    answer.mask = ~(kStatusInitDone | kStatusStepBusy);
  } else if (addr == kRegMaxTol) {
    answer.data = max_tolerance();
    if (committed_ && cycle <= commit_cycle_ + kMaxTolSettle && answer.data != max_tol_before_)
      answer.mask = 0;
  } else if (addr < kRegProfT) {
    answer.data = classes_[(addr - kRegClass) / 4].word();
  } else if (addr < kRegPktsGreen) {
    const Profile &profile = profiles_[(addr - kRegProfT) / 8];
    answer.data = (addr & 4) ? profile.tolerance : profile.byte_time;
  } else if (addr & kCounterHigh) {
    answer.data = latch_;
    if (!latch_known_) answer.mask = 0;
  } else {
    const unsigned index = (addr - kRegPktsGreen) / kCounterStride;
    const uint64_t count = counter(Counter(index));
    const bool known = index != kScrubInv && counters_settled && !counter_open_[index];
    answer.data = uint32_t(count);
    if (!known) answer.mask = 0;
    latch_ = uint32_t(count >> 32);
    latch_known_ = known;
  }
  return answer;
}

bool Engine::apb_write(uint16_t addr, uint32_t data, uint8_t strb, uint64_t cycle, bool counters_settled) {
  if (!mapped(addr) || read_only(addr) || (strb & 0xF) != 0xF) return true;
  if (addr >= kRegPktsGreen && (addr & kCounterHigh)) {
    latch_ = data;
    latch_known_ = true;
  } else if (addr >= kRegPktsGreen) {
    const unsigned index = (addr - kRegPktsGreen) / kCounterStride;
    counter_base_[index] = (uint64_t(latch_) << 32 | data) - counters_[index];
    counter_open_[index] = !counters_settled || !latch_known_;
  } else if (addr == kRegCtrl) {
    ctrl_ = data & 3;
  } else if (addr < kRegProfT) {
    classes_[(addr - kRegClass) / 4] = ClassEntry::from_word(data);
  } else {
    const unsigned index = (addr - kRegProfT) / 8;
    if (!(addr & 4)) {
      shadow_[index] = data & 0x1FFFFF;
    } else {
      const uint32_t tolerance = data & 0x3FFFFFFF;
      if (!profile_in_range(shadow_[index], tolerance)) return true;
      const uint32_t before = max_tolerance();
      if (!committed_ || cycle > commit_cycle_ + kMaxTolSettle) max_tol_before_ = before;
      profiles_[index] = {shadow_[index], tolerance};
      commit_cycle_ = cycle;
      committed_ = true;
    }
  }
  return false;
}

}  // namespace kp
