#include "kt_model.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

#include "kt_entropy.h"
#include "kt_stats.h"

namespace kt {

namespace {

constexpr uint64_t kClassMask = uint64_t(0xF) << 13;
constexpr uint64_t kActionMask = uint64_t(0x3) << 17;
constexpr uint64_t kEntropyMask = uint64_t(0xFF) << 19;
constexpr uint64_t kEntropyFlagsMask = uint64_t(0x3) << 46;
constexpr uint16_t kSampleMax = 0xFFFF;

std::string hex64(uint64_t value) {
  char buffer[24];
  std::snprintf(buffer, sizeof buffer, "0x%016llx", (unsigned long long)value);
  return buffer;
}

std::string verdict_text(uint64_t data) {
  const Verdict v = Verdict::unpack(data);
  char buffer[200];
  std::snprintf(buffer, sizeof buffer,
                "flow %u class %u action %u entropy 0x%02x seq %u flags new %d victim %d exp %d "
                "low %d inv %d nol4 %d notkeyed %d perr %d bank %d noprog %d",
                v.flow, v.cls, v.action, v.entropy, v.seq, v.new_flow, v.victim, v.exp_phase,
                v.entropy_low, v.entropy_invalid, v.no_l4, v.not_keyed, v.parse_error, v.bank,
                v.no_program);
  return buffer;
}

}  // namespace

// CONSTRUCTION AND RESET
Model::Model() {
  banks_[0] = std::make_shared<BankImage>();
  banks_[1] = std::make_shared<BankImage>();
  reset(0);
}

void Model::reset(uint64_t cycle) {
  // verdicts already seen are checked where no scanner op can precede them
  if (observing_) {
    while (applied_ < packet_base_ + packets_.size()) {
      Packet &p = packet_at(applied_);
      if (!p.observed || !safe_to_apply(p)) break;
      apply_packet(p);
      compare_verdict(p);
    }
    for (const Packet &p : packets_)
      if (p.observed && !p.returned) ++verdicts_unchecked_;
  }

  config_ = PacketConfig{};
  age_timeout_ = 0xFFFFFFFF;
  age_interval_ = 0;
  age_timeout_history_.assign(1, {cycle, age_timeout_});
  active_bank_ = 0;
  bank_valid_ = {false, false};
  pending_write_.reset();

  reset_cycle_ = cycle;
  sweep_done_cycle_.reset();
  now_ = cycle;

  scanner_intervals_.clear();
  scanner_open_.reset();
  quiet_point_ = cycle;
  walks_.clear();

  totals_lo_.fill(0);
  totals_hi_.fill(0);
  stall_cycles_.clear();
  stalls_unplaced_ = 0;
  export_cycles_.clear();
  aged_ = 0;
  flushed_ = 0;
  last_scanner_export_cycle_ = 0;
  counter_writes_.fill(CounterWrite{});
  latch_ = 0;
  latch_known_ = true;

  for (Entry &e : table_) e = Entry{};
  dither_ = kDitherSeed;

  packets_.clear();
  arrivals_.clear();
  first_cycles_.clear();
  packet_base_ = 0;
  applied_ = 0;
  returned_ = 0;
  verdicts_observed_ = 0;
  last_beats_ = 0;
  horizon_ = 0;
  evictions_expected_.clear();
}

void Model::set_settle_cycles(unsigned cycles) { settle_cycles_ = cycles; }
void Model::set_min_flight_cycles(unsigned cycles) { min_flight_cycles_ = cycles; }
void Model::set_scanner_slack(unsigned cycles) { scanner_slack_ = cycles; }

void Model::error(const std::string &message) {
  errors_.push_back(message);
  if (error_callback_) error_callback_(message);
}

void Model::see_cycle(uint64_t cycle) {
  if (cycle < now_) error("model called out of cycle order at cycle " + std::to_string(cycle));
  now_ = std::max(now_, cycle);
}

unsigned Model::occupancy() const {
  unsigned count = 0;
  for (const Entry &e : table_) count += e.valid;
  return count;
}

// PACKETS
Model::Packet &Model::packet_at(uint64_t id) {
  if (id < packet_base_ || id >= packet_base_ + packets_.size())
    throw std::out_of_range("packet " + std::to_string(id) + " is not held");
  return packets_[id - packet_base_];
}

const Model::Packet &Model::packet_at(uint64_t id) const {
  if (id < packet_base_ || id >= packet_base_ + packets_.size())
    throw std::out_of_range("packet " + std::to_string(id) + " is not held");
  return packets_[id - packet_base_];
}

const Parsed &Model::parsed(uint64_t id) const { return packet_at(id).parsed; }

Parsed Model::parse_only(const std::vector<uint8_t> &frame, uint8_t tuser, bool port_mode,
                         bool key_v6) {
  return parse_frame(frame, -1, tuser, port_mode, key_v6);
}

uint64_t Model::packet(const std::vector<uint8_t> &frame, int keep_fault_beat, uint8_t tuser,
                       uint64_t time_ns, uint64_t cycle) {
  see_cycle(cycle);
  if (pending_write_) error("packet() while an APB write waits for apb_resolve()");
  if (!sweep_done_cycle_ || *sweep_done_cycle_ > cycle + 1) sweep_done_cycle_ = cycle + 1;

  Packet p;
  p.id = packet_base_ + packets_.size();
  p.config = config_;
  p.config.bank = active_bank_;
  p.config.bank_valid = bank_valid_[active_bank_];
  p.program = banks_[active_bank_];
  p.tuser = tuser & 3;
  p.parsed = parse_frame(frame, keep_fault_beat, tuser, p.config.port_mode, p.config.key_v6);
  p.arrival = uint32_t(time_ns >> p.config.tscale);
  p.first_cycle = cycle;
  if (p.parsed.keep_fault_early) p.keep_early = true;
  if (p.parsed.keep_fault_late) p.keep_late = true;

  arrivals_.push_back(p.arrival);
  first_cycles_.push_back(cycle);
  packets_.push_back(std::move(p));
  return packets_.back().id;
}

void Model::last_beat(uint64_t cycle) {
  see_cycle(cycle);
  const uint64_t id = last_beats_++;
  if (id < packet_base_) return;
  if (id >= packet_base_ + packets_.size()) {
    error("TLAST reported for a frame without a first beat");
    return;
  }
  packet_at(id).last_cycle = cycle;
}

void Model::rx_stall_cycle(uint64_t cycle) {
  see_cycle(cycle);
  stall_cycles_.push_back(cycle);
}

bool Model::settled(const Packet &packet, uint64_t cycle) const {
  if (!packet.applied) return false;
  if (packet.parsed.keep_fault_unsure && !packet.keep_early && !packet.keep_late) return false;
  if (!packet.last_cycle || !packet.verdict_cycle) return false;
  uint64_t latest = std::max(*packet.last_cycle, *packet.verdict_cycle);
  if (packet.expected && packet.expected->eviction) {
    if (!packet.export_cycle) return false;
    latest = std::max(latest, *packet.export_cycle);
  }
  return latest + settle_cycles_ < cycle;
}

bool Model::in_flight_surely(const Packet &packet, uint64_t cycle) const {
  return packet.first_cycle < cycle && cycle <= packet.first_cycle + min_flight_cycles_;
}

bool Model::in_flight_maybe(const Packet &packet, uint64_t cycle) const {
  if (packet.first_cycle >= cycle) return false;
  return !(packet.verdict_cycle && *packet.verdict_cycle + settle_cycles_ < cycle);
}

// A keep fault between the two readings of record formation is settled by
// the parse-error flag of the observed verdict. Without one the fault is
// taken as late, the literal reading for a packet with a full window.
void Model::decide_keep_fault(Packet &packet) {
  if (!packet.parsed.keep_fault_unsure || packet.keep_early || packet.keep_late) return;
  if (packet.parsed.parse_error) {
    packet.keep_late = true;  // flag the same either way, LATE_KEEP stays open
    return;
  }
  if (packet.observed && Verdict::unpack(*packet.observed).parse_error)
    packet.keep_early = true;
  else
    packet.keep_late = true;
}

void Model::apply_packet(Packet &packet) {
  if (packet.applied) return;
  decide_keep_fault(packet);

  Parsed parsed = packet.parsed;
  const PacketConfig &cfg = packet.config;
  bool masked_features = false;
  if (packet.keep_early) {
    parsed.parse_error = true;
    parsed.keyed = false;
    parsed.no_l4 = false;
    parsed.pay_bytes = 0;
    masked_features = true;
  }

  ExpectedVerdict out;
  out.id = packet.id;
  Verdict &v = out.fields;
  v.seq = uint16_t(packet.id);
  v.bank = cfg.bank;
  v.no_program = !cfg.bank_valid;
  v.no_l4 = parsed.no_l4;
  v.not_keyed = !parsed.keyed;
  v.parse_error = parsed.parse_error;

  // entropy
  const EntropyResult entropy = entropy_estimate(parsed.payload, parsed.pay_bytes, cfg.ent_m,
                                                 cfg.ent_n, cfg.ent_thr);
  v.entropy = uint8_t(entropy.value >> 8);
  v.entropy_low = !entropy.invalid && entropy.low;
  v.entropy_invalid = entropy.invalid;

  std::array<uint16_t, kFeatures> &f = out.features;
  f[0] = parsed.length;
  f[7] = entropy.value;
  f[8] = parsed.sport;
  f[9] = parsed.dport;
  f[10] = parsed.protocol;
  f[11] = parsed.port;

  // flow table
  auto &counts = packet.counts;
  if (parsed.keyed) {
    const unsigned base = parsed.set * kWays;
    int hit_way = -1;
    for (unsigned way = 0; way < kWays; ++way)
      if (table_[base + way].valid && table_[base + way].tag == parsed.tag) {
        hit_way = int(way);
        break;
      }

    if (hit_way >= 0) {
      Entry &e = table_[base + unsigned(hit_way)];
      const uint32_t idle = packet.arrival - e.last;
      const uint16_t iat = uint16_t(std::min<uint32_t>(idle, kSampleMax));
      const StatsStep step = stats_update(e.stats, e.real, e.count, parsed.length, iat, cfg.wexp,
                                          dither_take(dither_));
      e.count = uint16_t(e.count == kSampleMax ? kSampleMax : e.count + 1);
      e.last = packet.arrival;
      e.stats = step.stats;
      e.real = step.real;
      v.flow = uint16_t(base + unsigned(hit_way));
      v.exp_phase = step.exp_phase;
      f[1] = iat;
      f[2] = e.count;
      counts[kHits] = 1;
    } else {
      unsigned way = kWays;
      for (unsigned w = 0; w < kWays; ++w)
        if (!table_[base + w].valid) {
          way = w;
          break;
        }
      if (way == kWays) {
        way = 0;
        uint32_t oldest = packet.arrival - table_[base].last;
        for (unsigned w = 1; w < kWays; ++w) {
          const uint32_t idle = packet.arrival - table_[base + w].last;
          if (idle > oldest) {
            oldest = idle;
            way = w;
          }
        }
      }
      Entry &e = table_[base + way];
      if (e.valid) {
        ExportRecord record;
        record.reason = ExportReason::evicted;
        record.flow = uint16_t(base + way);
        record.tag = e.tag;
        record.count = e.count;
        record.last = e.last;
        record.stats = e.stats;
        record.op_time = packet.arrival;
        record.next_seq = uint16_t(packet.id + 1);
        out.eviction = record;
        v.victim = true;
        counts[kEvicted] = 1;
        if (observing_) evictions_expected_.push_back({packet.id, record});
      }
      const StatsStep step = stats_first(parsed.length);
      e = Entry{};
      e.valid = true;
      e.tag = parsed.tag;
      e.count = 1;
      e.last = packet.arrival;
      e.stats = step.stats;
      e.real = step.real;
      v.flow = uint16_t(base + way);
      v.new_flow = true;
      v.exp_phase = step.exp_phase;
      f[1] = 0;
      f[2] = 1;
      counts[kNewFlows] = 1;
    }
    const Entry &e = table_[v.flow];
    f[3] = mean_code(e.stats.len_mean);
    f[4] = var_code(e.stats.len_var);
    f[5] = mean_code(e.stats.iat_mean);
    f[6] = var_code(e.stats.iat_var);
  }
  f[12] = v.flag_feature();

  // tree
  if (cfg.bank_valid) {
    const TreeResult tree = tree_walk(packet.program->nodes, packet.program->written, f);
    v.cls = tree.cls;
    v.action = tree.action;
    if (!tree.known) out.mask &= ~(kClassMask | kActionMask);
  }
  if (masked_features) out.mask &= ~(kClassMask | kActionMask | kEntropyMask | kEntropyFlagsMask);
  out.data = v.pack();

  // counters
  counts[kRx] = 1;
  if (cfg.port_mode || packet.tuser == 0)
    counts[kPort0 + packet.tuser] = 1;
  else
    counts[kPort0] = counts[kPort0 + packet.tuser] = 2;  // either reading
  counts[kNotKeyed] = v.not_keyed;
  counts[kNoL4] = v.no_l4;
  counts[kParseErr] = v.parse_error;
  counts[kLateKeep] = packet.keep_late ? (packet.parsed.parse_error && packet.parsed.keep_fault_unsure ? 2 : 1) : 0;
  counts[kLenSat] = packet.keep_early ? 2 : parsed.length_saturated;
  counts[kEntLow] = masked_features ? 2 : v.entropy_low;

  packet.expected = out;
  packet.applied = true;
  if (keep_history_) history_.push_back(out);
  ++applied_;
}

void Model::compare_verdict(Packet &packet) {
  if (!packet.observed || !packet.expected || packet.returned) return;
  packet.returned = true;
  ++verdicts_checked_;
  const ExpectedVerdict &e = *packet.expected;
  if (((*packet.observed ^ e.data) & e.mask) != 0)
    error("verdict of packet " + std::to_string(packet.id) + ": observed " +
          hex64(*packet.observed) + " (" + verdict_text(*packet.observed) + "), expected " +
          hex64(e.data) + " (" + verdict_text(e.data) + ") mask " + hex64(e.mask));
}

void Model::trim_packets() {
  while (!packets_.empty()) {
    Packet &p = packets_.front();
    if (!p.returned || !settled(p, now_)) break;
    for (unsigned c = 0; c < kPacketCounters; ++c) {
      totals_lo_[c] += p.counts[c] == 1;
      totals_hi_[c] += p.counts[c] >= 1;
    }
    ++totals_lo_[kVerdictsSent];
    ++totals_hi_[kVerdictsSent];
    packets_.pop_front();
    ++packet_base_;
  }
}

// OPERATION ORDER
void Model::scanner_activity(uint64_t cycle) {
  const bool flushing = !walks_.empty() && !walks_.back().end_cycle;
  const bool aging = age_interval_ != 0 && age_timeout_ != 0xFFFFFFFF;
  const bool active = flushing || aging;
  if (active && !scanner_open_) {
    scanner_open_ = cycle;
  } else if (!active && scanner_open_) {
    scanner_intervals_.push_back({*scanner_open_, cycle + scanner_slack_});
    scanner_open_.reset();
  }
}

bool Model::scanner_active_between(uint64_t from, uint64_t to) const {
  if (scanner_open_ && *scanner_open_ <= to) return true;
  for (const auto &interval : scanner_intervals_)
    if (interval.first <= to && interval.second >= from) return true;
  return false;
}

bool Model::scanner_quiet(uint64_t cycle) const {
  return !scanner_active_between(quiet_point_, cycle);
}

// A packet is applied once no scanner export can still be placed before it
bool Model::safe_to_apply(const Packet &packet) const {
  if (packet.id < horizon_) return true;
  const uint64_t from = packet.id == 0 ? reset_cycle_ : first_cycles_[packet.id - 1];
  const uint64_t to = packet.verdict_cycle ? *packet.verdict_cycle : UINT64_MAX;
  return !scanner_active_between(from, to);
}

void Model::advance() {
  while (applied_ < packet_base_ + packets_.size()) {
    Packet &p = packet_at(applied_);
    if (!p.observed || !safe_to_apply(p)) break;
    apply_packet(p);
  }
  for (uint64_t id = std::max(returned_, packet_base_); id < applied_; ++id) {
    Packet &p = packet_at(id);
    if (!p.observed) break;
    compare_verdict(p);
    returned_ = id + 1;
  }
  trim_packets();
}

void Model::apply_until(uint64_t id) {
  while (applied_ < id) apply_packet(packet_at(applied_));
}

uint64_t Model::absolute_seq(uint16_t seq16) const {
  const uint64_t accepted = packets_accepted();
  const uint64_t delta = uint16_t(uint16_t(accepted) - seq16);
  return accepted >= delta ? accepted - delta : seq16;
}

void Model::missing_evictions_before(uint64_t id) {
  while (!evictions_expected_.empty() && evictions_expected_.front().id < id) {
    error("eviction export of packet " + std::to_string(evictions_expected_.front().id) +
          " missing: " + evictions_expected_.front().record.text());
    evictions_expected_.pop_front();
  }
}

void Model::match_eviction(const ExportRecord &record, uint64_t packet_id, uint64_t cycle) {
  missing_evictions_before(packet_id);
  if (evictions_expected_.empty() || evictions_expected_.front().id != packet_id) {
    error("unexpected eviction export for packet " + std::to_string(packet_id) + ": " +
          record.text());
    return;
  }
  const ExportRecord expected = evictions_expected_.front().record;
  evictions_expected_.pop_front();
  ++exports_checked_;
  if (!(expected == record))
    error("eviction export of packet " + std::to_string(packet_id) + ": observed " +
          record.text() + ", expected " + expected.text());
  if (packet_id >= packet_base_ && packet_id < packet_base_ + packets_.size())
    packet_at(packet_id).export_cycle = cycle;
}

void Model::observe_verdict(uint64_t data, uint64_t cycle) {
  see_cycle(cycle);
  observing_ = true;
  const uint64_t id = verdicts_observed_++;
  if (id >= packets_accepted()) {
    error("verdict " + hex64(data) + " without an accepted packet");
    return;
  }
  Packet &p = packet_at(id);
  p.observed = data;
  p.verdict_cycle = cycle;
  if (p.applied && !p.returned) {
    compare_verdict(p);
    returned_ = std::max(returned_, id + 1);
  }
  advance();
}

void Model::observe_export(const Wide &data, uint64_t cycle, uint64_t time_ns) {
  see_cycle(cycle);
  observing_ = true;
  export_cycles_.push_back(cycle);
  const ExportRecord record = ExportRecord::unpack(data);
  if (data[3] >> 61) error("export reserved bits set: " + record.text());
  const uint64_t position = absolute_seq(record.next_seq);

  if (record.reason == ExportReason::evicted) {
    if (position == 0 || position > packets_accepted()) {
      error("eviction export names no accepted packet: " + record.text());
      return;
    }
    const uint64_t id = position - 1;
    horizon_ = std::max(horizon_, position);
    if (applied_ <= id) {
      apply_until(id);
      missing_evictions_before(id);
      apply_packet(packet_at(id));
    }
    match_eviction(record, id, cycle);
  } else if (record.reason == ExportReason::aged || record.reason == ExportReason::flushed) {
    last_scanner_export_cycle_ = cycle;
    if (position < applied_) {
      error("scanner export placed before packet " + std::to_string(applied_ - 1) +
            ", which the model had already applied (scanner thought idle): " + record.text());
    } else {
      apply_until(position);
      missing_evictions_before(position);
      horizon_ = std::max(horizon_, position);
    }
    const std::string problem = check_scanner(record, position, cycle, time_ns);
    if (!problem.empty()) error(problem);
    apply_scanner(record, cycle, time_ns);
  } else {
    error("export with reason 0: " + record.text());
  }
  advance();
}

std::string Model::check_scanner(const ExportRecord &record, uint64_t position, uint64_t cycle,
                                 uint64_t time_ns) {
  ++exports_checked_;
  const Entry &e = table_[record.flow];
  const std::string what = record.reason == ExportReason::aged ? "aged" : "flushed";
  if (!e.valid) return what + " export of an invalid entry: " + record.text();
  ExportRecord expected = record;
  expected.tag = e.tag;
  expected.count = e.count;
  expected.last = e.last;
  expected.stats = e.stats;
  if (!(expected == record))
    return what + " export differs from the table: observed " + record.text() + ", expected " +
           expected.text();

  // operation time lies between the previous packet and the observation
  if (position > 0 && time_ns != 0) {
    const uint32_t previous = arrivals_[position - 1];
    const uint32_t observed_now = uint32_t(time_ns >> config_.tscale);
    if (uint32_t(record.op_time - previous) > uint32_t(observed_now - previous))
      return what + " export operation time outside [previous packet, observation]: " +
             record.text();
  }

  // aging condition against any timeout live since the previous packet
  if (record.reason == ExportReason::aged) {
    const uint64_t from = position > 0 ? first_cycles_[position - 1] : reset_cycle_;
    bool allowed = false;
    for (size_t i = 0; i < age_timeout_history_.size(); ++i) {
      const uint64_t begin = age_timeout_history_[i].first;
      const uint64_t end = i + 1 < age_timeout_history_.size() ? age_timeout_history_[i + 1].first : UINT64_MAX;
      if (end < from || (cycle != 0 && begin > cycle)) continue;
      if (uint32_t(record.op_time - e.last) > age_timeout_history_[i].second) allowed = true;
    }
    if (!allowed) return "aged export before its timeout: " + record.text();
  }
  return "";
}

void Model::apply_scanner(const ExportRecord &record, uint64_t cycle, uint64_t time_ns) {
  (void)time_ns;
  if (record.reason == ExportReason::aged) ++aged_;
  if (record.reason == ExportReason::flushed) {
    ++flushed_;
    flush_export(record.flow);
  }
  table_[record.flow].valid = false;
  for (FlushWalk &walk : walks_) walk.clear[record.flow] = 1;
  (void)cycle;
}

std::string Model::apply_scanner_export(const ExportRecord &record, uint64_t cycle,
                                        uint64_t time_ns) {
  if (cycle) see_cycle(cycle);
  const uint64_t position = absolute_seq(record.next_seq);
  if (position < applied_)
    return "scanner export placed before packet " + std::to_string(applied_ - 1) +
           ", already applied";
  apply_until(position);
  std::string problem = check_scanner(record, position, cycle, time_ns);
  apply_scanner(record, cycle, time_ns);
  return problem;
}

ExpectedVerdict Model::next_verdict(std::optional<uint64_t> observed) {
  if (returned_ >= packets_accepted()) throw std::logic_error("next_verdict() with no packet left");
  Packet &p = packet_at(returned_);
  if (observed) p.observed = observed;
  apply_until(returned_ + 1);
  p.returned = true;
  ++returned_;
  ++verdicts_checked_;
  return *p.expected;
}

// FLUSH WALK
void Model::flush_export(unsigned pair) {
  if (walks_.empty()) {
    error("flushed export of pair " + std::to_string(pair) + " without a flush command");
    return;
  }
  // Exports of a finished walk may still trail the next walk's start
  if (walks_.size() > 1 && int(pair) <= walks_.front().last_pair) {
    flush_final_check(walks_.front());
    walks_.pop_front();
  }
  FlushWalk &walk = walks_.front();
  if (int(pair) <= walk.last_pair) {
    error("flush walk exported pair " + std::to_string(pair) + " after pair " +
          std::to_string(walk.last_pair));
    return;
  }
  for (int q = walk.last_pair + 1; q < int(pair); ++q)
    if (!walk.clear[q])
      error("flush walk skipped valid pair " + std::to_string(q) + " (exported " +
            std::to_string(pair) + " next)");
  walk.last_pair = int(pair);
  for (unsigned q = pair + 1; q < kPairs; ++q) walk.clear[q] = !table_[q].valid;
}

void Model::flush_final_check(FlushWalk &walk) {
  for (int q = walk.last_pair + 1; q < int(kPairs); ++q)
    if (!walk.clear[q]) error("flush walk ended without pair " + std::to_string(q));
  walk.last_pair = int(kPairs);
}

void Model::flush_ended(uint64_t cycle) {
  if (walks_.empty() || walks_.back().end_cycle) return;
  walks_.back().end_cycle = cycle;
  scanner_activity(cycle);
}

void Model::drain(uint64_t cycle) {
  see_cycle(cycle);
  for (Packet &p : packets_) {
    if (!p.last_cycle) p.last_cycle = cycle;
    if (!p.verdict_cycle) p.verdict_cycle = cycle;
  }
  if (observing_) {
    if (verdicts_observed_ < packets_accepted())
      error("drain with " + std::to_string(packets_accepted() - verdicts_observed_) +
            " verdicts missing");
    apply_until(packets_accepted());
    missing_evictions_before(UINT64_MAX);
    for (uint64_t id = std::max(returned_, packet_base_); id < applied_; ++id) {
      compare_verdict(packet_at(id));
      returned_ = id + 1;
    }
  }
  while (!walks_.empty() && walks_.front().end_cycle) {
    flush_final_check(walks_.front());
    walks_.pop_front();
  }
  if (!scanner_open_) quiet_point_ = cycle;
  trim_packets();
}

}  // namespace kt
