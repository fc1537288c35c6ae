#include <algorithm>

#include "kt_model.h"

namespace kt {

namespace {

constexpr uint16_t kNodeEnd = kRegNode + 4 * kNodes;
constexpr uint16_t kCounterEnd = kRegRxPkts + kCounterStride * kCounters;
constexpr uint64_t kSweepCyclesMin = 2000;     // "about 2,050 cycles"
constexpr uint64_t kFlushCyclesMin = kPairs;  // one pair per operation at most

bool is_counter(uint16_t addr) { return addr >= kRegRxPkts && addr < kCounterEnd && (addr & 3) == 0; }
unsigned counter_of(uint16_t addr) { return (addr - kRegRxPkts) / kCounterStride; }
bool is_counter_high(uint16_t addr) { return is_counter(addr) && (addr & kCounterHigh); }

}  // namespace

// ADDRESS MAP
bool Model::addr_mapped(uint16_t addr) const {
  if (addr & 3) return false;
  if (addr <= kRegInflight) return true;
  if (addr >= kRegRxPkts && addr < kCounterEnd) return true;
  return addr >= kRegNode && addr < kNodeEnd;
}

bool Model::addr_read_only(uint16_t addr) const {
  return addr == kRegId || addr == kRegStatus || addr == kRegOccupancy || addr == kRegInflight;
}

uint32_t Model::ctrl_word() const {
  return uint32_t(config_.port_mode) | uint32_t(config_.key_v6) << 1 |
         uint32_t(config_.ent_m) << 2 | uint32_t(config_.ent_n) << 4 | uint32_t(config_.wexp) << 8;
}

// BUSY CONDITIONS
Model::Range Model::inflight(unsigned bank, uint64_t cycle) const {
  Range r;
  for (const Packet &p : packets_)
    if (p.config.bank == bank) r.add(in_flight_surely(p, cycle), in_flight_maybe(p, cycle));
  return r;
}

Model::Tri Model::shadow_busy(uint64_t cycle) const {
  const Range r = inflight(active_bank_ ^ 1u, cycle);
  if (r.lo > 0) return Tri::yes;
  return r.hi == 0 ? Tri::no : Tri::unknown;
}

// A first beat counts from the cycle after its acceptance
Model::Tri Model::block_idle(uint64_t cycle) const {
  bool all_settled = true;
  for (const Packet &p : packets_) {
    if (in_flight_surely(p, cycle)) return Tri::no;
    if (p.first_cycle < cycle && !settled(p, cycle)) all_settled = false;
  }
  if (!scanner_quiet(cycle)) return Tri::unknown;
  // unapplied packets only add entries, so the applied table is a lower bound
  const unsigned valid = occupancy();
  if (valid > 0) return Tri::no;
  return all_settled ? Tri::yes : Tri::unknown;
}

Model::Tri Model::flush_busy(uint64_t cycle) const {
  if (walks_.empty()) return Tri::no;
  const FlushWalk &walk = walks_.back();
  if (cycle <= walk.start_cycle) return Tri::no;
  if (walk.end_cycle) return cycle >= *walk.end_cycle ? Tri::no : Tri::unknown;
  return cycle <= walk.start_cycle + kFlushCyclesMin ? Tri::yes : Tri::unknown;
}

Model::Tri Model::init_done(uint64_t cycle) const {
  if (sweep_done_cycle_ && cycle >= *sweep_done_cycle_) return Tri::yes;
  if (cycle < reset_cycle_ + kSweepCyclesMin) return Tri::no;
  return Tri::unknown;
}

Model::Range Model::packet_counter(Counter counter, uint64_t cycle) const {
  Range r;
  r.lo = totals_lo_[counter];
  r.hi = totals_hi_[counter];
  for (const Packet &p : packets_) {
    if (p.first_cycle >= cycle) continue;
    if (counter == kVerdictsSent) {
      r.add(p.verdict_cycle && *p.verdict_cycle + settle_cycles_ < cycle,
            p.verdict_cycle && *p.verdict_cycle < cycle);
    } else if (!p.applied) {
      r.add(false, true);
    } else if (settled(p, cycle)) {
      r.add(p.counts[counter] == 1, p.counts[counter] == 2);
    } else {
      r.add(false, p.counts[counter] >= 1);
    }
  }
  return r;
}

// READ
ApbResult Model::read_register(uint16_t addr, uint64_t cycle) const {
  ApbResult r;
  if (!addr_mapped(addr)) {
    r.slverr = true;
    r.data_mask = 0;
    return r;
  }
  auto from_range = [&r](const Range &range) {
    r.data = uint32_t(range.lo);
    r.data_mask = range.lo == range.hi ? 0xFFFFFFFF : 0;
  };
  constexpr unsigned kLevel7First = 127;
  if (addr >= kRegNode) {
    const unsigned index = (addr - kRegNode) / 4;
    const BankImage &bank = *banks_[active_bank_ ^ 1u];
    // Level-7 nodes keep only class and action and read back as leaves
    r.data = index >= kLevel7First ? (0x80000000u | (bank.nodes[index].word() & 0x3Fu))
                                   : bank.nodes[index].word();
    r.data_mask = bank.written[index] ? 0xFFFFFFFF : 0;
    return r;
  }

  switch (addr) {
    case kRegId: r.data = kIdValue; break;
    case kRegCtrl: r.data = ctrl_word(); break;
    case kRegEntThr: r.data = config_.ent_thr; break;
    case kRegTscale: r.data = config_.tscale; break;
    case kRegAgeTimeout: r.data = age_timeout_; break;
    case kRegAgeInterval: r.data = age_interval_; break;
    case kRegCmd: r.data = 0; break;
    case kRegStatus: {
      const Tri bits[] = {init_done(cycle),
                          flush_busy(cycle),
                          active_bank_ ? Tri::yes : Tri::no,
                          bank_valid_[0] ? Tri::yes : Tri::no,
                          bank_valid_[1] ? Tri::yes : Tri::no,
                          shadow_busy(cycle),
                          block_idle(cycle)};
      for (unsigned bit = 0; bit < 7; ++bit) {
        if (bits[bit] == Tri::yes) r.data |= 1u << bit;
        if (bits[bit] == Tri::unknown) r.data_mask &= ~(1u << bit);
      }
      break;
    }
    case kRegOccupancy: {
      r.data = occupancy();
      bool known = scanner_quiet(cycle);
      for (const Packet &p : packets_)
        if (p.first_cycle < cycle && !settled(p, cycle)) known = false;
      if (!known) r.data_mask = 0;
      break;
    }
    case kRegInflight: {
      const Range bank0 = inflight(0, cycle);
      const Range bank1 = inflight(1, cycle);
      r.data = uint32_t(bank0.lo & 0xFF) | uint32_t(bank1.lo & 0xFF) << 8;
      r.data_mask = 0xFFFF0000 | (bank0.lo == bank0.hi ? 0xFF : 0) | (bank1.lo == bank1.hi ? 0xFF00 : 0);
      break;
    }
    default:
      break;
  }
  if (is_counter_high(addr)) {
    r.data = latch_;
    r.data_mask = latch_known_ ? 0xFFFFFFFF : 0;
  } else if (is_counter(addr)) {
    bool open = false;
    from_range(counter_value(counter_of(addr), cycle, open));
    if (open) r.data_mask = 0;
  }
  return r;
}

// Events since reset of counter index, and whether the specification leaves them open
Model::Range Model::counter_events(unsigned index, uint64_t cycle, bool &open) const {
  auto from_cycles = [&](const std::vector<uint64_t> &events) {
    Range range;
    for (auto it = events.rbegin(); it != events.rend(); ++it) {
      if (*it >= cycle) continue;
      range.add(*it + settle_cycles_ < cycle, true);
    }
    return range;
  };
  static const Counter packet_counters[kCounters] = {
      kRx,      kPort0, kPort1,  kPort2,    kPort3,       kPacketCounters, kNotKeyed,
      kNoL4,    kParseErr, kLateKeep, kLenSat, kHits,     kNewFlows,       kEvicted,
      kPacketCounters, kPacketCounters, kEntLow, kVerdictsSent, kPacketCounters};
  const uint16_t addr = uint16_t(kRegRxPkts + kCounterStride * index);
  open = false;
  Range range;
  switch (addr) {
    case kRegRxStalls:
      range = from_cycles(stall_cycles_);
      open = stalls_unplaced_ != 0;
      break;
    case kRegAged:
    case kRegFlushed:
      range.lo = range.hi = addr == kRegAged ? aged_ : flushed_;
      open = !scanner_quiet(cycle) ||
             (last_scanner_export_cycle_ && last_scanner_export_cycle_ + settle_cycles_ >= cycle);
      break;
    case kRegExports:
      range = from_cycles(export_cycles_);
      range.hi += evictions_expected_.size();
      for (const Packet &p : packets_)
        if (p.first_cycle < cycle && !settled(p, cycle)) ++range.hi;
      if (!scanner_quiet(cycle)) ++range.hi;
      break;
    default:
      range = packet_counter(packet_counters[index], cycle);
      break;
  }
  return range;
}

// The 64-bit count, from the events and the last write
Model::Range Model::counter_value(unsigned index, uint64_t cycle, bool &open) const {
  Range range = counter_events(index, cycle, open);
  const CounterWrite &write = counter_writes_[index];
  if (!write.active) return range;
  const uint64_t lo = range.lo > write.at_write.hi ? range.lo - write.at_write.hi : 0;
  const uint64_t hi = range.hi - write.at_write.lo;
  range.lo = write.value + lo;
  range.hi = write.value + hi;
  open = open || write.open;
  return range;
}

ApbResult Model::apb_read(uint16_t addr, uint64_t cycle) {
  see_cycle(cycle);
  if (pending_write_) error("apb_read() while an APB write waits for apb_resolve()");
  trim_packets();
  const ApbResult r = read_register(addr, cycle);
  // A low-word read latches the high word of the same count
  if (is_counter(addr) && !is_counter_high(addr)) {
    bool open = false;
    const Range range = counter_value(counter_of(addr), cycle, open);
    latch_ = uint32_t(range.lo >> 32);
    latch_known_ = !open && (range.lo >> 32) == (range.hi >> 32);
  }
  return r;
}

// WRITE
ApbResult Model::apb_write(uint16_t addr, uint32_t data, uint8_t strb, uint64_t cycle) {
  see_cycle(cycle);
  if (pending_write_) error("apb_write() while an APB write waits for apb_resolve()");
  trim_packets();
  ApbResult r;
  r.data_mask = 0;
  const PendingWrite write{addr, data, cycle};
  // First beats wait during the access phase of every TSCALE write
  if (addr == kRegTscale && !first_cycles_.empty() && first_cycles_.back() == cycle)
    error("first beat accepted in the access phase of a TSCALE write, cycle " + std::to_string(cycle));
  if (!addr_mapped(addr) || strb != 0xF || addr_read_only(addr)) {
    r.slverr = true;
    return r;
  }

  Tri refuse = Tri::no;
  if (addr == kRegCtrl) {
    const unsigned m = (data >> 2) & 3;
    const unsigned n = (data >> 4) & 0xF;
    const unsigned k = (data >> 8) & 0xF;
    if (m == 3 || n < 4 || n > 8 || k < 8 || k > 12) refuse = Tri::yes;
  } else if (addr == kRegTscale) {
    const unsigned value = data & 0x1F;
    if (value > 20) {
      refuse = Tri::yes;
    } else if (value != config_.tscale) {
      const Tri idle = block_idle(cycle);
      refuse = idle == Tri::yes ? Tri::no : (idle == Tri::no ? Tri::yes : Tri::unknown);
    }
  } else if (addr == kRegCmd) {
    const Tri flush = (data & 1) ? flush_busy(cycle) : Tri::no;
    const Tri commit = (data & 2) ? shadow_busy(cycle) : Tri::no;
    if (flush == Tri::yes || commit == Tri::yes)
      refuse = Tri::yes;
    else if (flush == Tri::unknown || commit == Tri::unknown)
      refuse = Tri::unknown;
  } else if (addr >= kRegNode) {
    refuse = shadow_busy(cycle);
  }

  if (refuse == Tri::unknown) {
    pending_write_ = write;
    r.slverr_known = false;
    return r;
  }
  r.slverr = refuse == Tri::yes;
  if (!r.slverr) perform_write(write);
  return r;
}

void Model::apb_resolve(bool observed_slverr) {
  if (!pending_write_) {
    error("apb_resolve() without an open write");
    return;
  }
  const PendingWrite write = *pending_write_;
  pending_write_.reset();
  if (!observed_slverr) perform_write(write);
}

void Model::perform_write(const PendingWrite &write) {
  const uint32_t data = write.data;
  switch (write.addr) {
    case kRegCtrl:
      config_.port_mode = data & 1;
      config_.key_v6 = (data >> 1) & 1;
      config_.ent_m = (data >> 2) & 3;
      config_.ent_n = (data >> 4) & 0xF;
      config_.wexp = (data >> 8) & 0xF;
      return;
    case kRegEntThr: config_.ent_thr = data & 0xFFFF; return;
    case kRegTscale: config_.tscale = data & 0x1F; return;
    case kRegAgeTimeout:
      age_timeout_ = data;
      age_timeout_history_.push_back({write.cycle, data});
      scanner_activity(write.cycle);
      return;
    case kRegAgeInterval:
      age_interval_ = data;
      scanner_activity(write.cycle);
      return;
    case kRegCmd:
      if (data & 1) {
        flush_ended(write.cycle);  // an accepted flush proves the last walk over
        FlushWalk walk;
        walk.start_cycle = write.cycle;
        walk.clear.resize(kPairs);
        for (unsigned q = 0; q < kPairs; ++q) walk.clear[q] = !table_[q].valid;
        walks_.push_back(std::move(walk));
        scanner_activity(write.cycle);
      }
      if (data & 2) {
        active_bank_ ^= 1u;
        bank_valid_[active_bank_] = true;
      }
      return;
    default:
      break;
  }
  if (is_counter_high(write.addr)) {
    latch_ = data;
    latch_known_ = true;
  } else if (is_counter(write.addr)) {
    CounterWrite &counter = counter_writes_[counter_of(write.addr)];
    bool open = false;
    const Range events = counter_events(counter_of(write.addr), write.cycle, open);
    counter.active = true;
    counter.open = open || !latch_known_;
    counter.value = uint64_t(latch_) << 32 | data;
    counter.at_write = events;
  }
  if (write.addr >= kRegNode && write.addr < kNodeEnd) {
    const unsigned shadow = active_bank_ ^ 1u;
    if (banks_[shadow].use_count() > 1) banks_[shadow] = std::make_shared<BankImage>(*banks_[shadow]);
    const unsigned index = (write.addr - kRegNode) / 4;
    banks_[shadow]->nodes[index] = Node::from_word(data);
    banks_[shadow]->written[index] = true;
  }
}

void Model::observe_status(uint32_t observed, uint64_t cycle) {
  see_cycle(cycle);
  if ((observed & 1) && (!sweep_done_cycle_ || *sweep_done_cycle_ > cycle)) sweep_done_cycle_ = cycle;
  if (!(observed & 2) && !walks_.empty() && !walks_.back().end_cycle &&
      cycle > walks_.back().start_cycle)
    flush_ended(cycle);
}

}  // namespace kt
