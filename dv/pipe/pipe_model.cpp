#include "pipe_model.h"

namespace pipe_model {

Stats alu_update(const Stats& prior, uint16_t len, uint16_t iat, uint16_t count, uint8_t wexp) {
  Stats next;
  next.len_mean = (prior.len_mean + len) & kMeanMask;
  next.len_var = (prior.len_var * 3u + len + count) & kVarMask;
  next.iat_mean = (prior.iat_mean + iat) & kMeanMask;
  next.iat_var = (prior.iat_var * 5u + iat + wexp) & kVarMask;
  return next;
}

Stats alu_init(uint16_t len) {
  Stats next;
  next.len_mean = len;
  return next;
}

void alu_codes(const Stats& stats, std::array<uint16_t, kFeatures>& feat) {
  feat[kFeatLenMean] = static_cast<uint16_t>(stats.len_mean);
  feat[kFeatLenVar] = static_cast<uint16_t>(stats.len_var);
  feat[kFeatIatMean] = static_cast<uint16_t>(stats.iat_mean);
  feat[kFeatIatVar] = static_cast<uint16_t>(stats.iat_var >> 10);
}

Model::Model(unsigned sets, unsigned ways) : sets_(sets), ways_(ways) { reset(); }

void Model::reset() {
  table_.assign(static_cast<size_t>(sets_) * ways_, Entry{});
  occupancy_ = 0;
  next_seq_ = 0;
}

OpResult Model::packet(const Packet& pkt, int64_t slot) {
  OpResult result;
  result.has_tree = true;
  TreeRecord& tree = result.tree;

  // Entropy as the testbench stand-in gives it
  const bool ent_invalid = pkt.pay_bytes == 0;
  const uint16_t ent_value = ent_invalid ? 0xFFFF : pkt.pay_word;
  const bool ent_low = !ent_invalid && ent_value < pkt.ent_thr;

  uint16_t flags = 0;
  if (ent_low) flags |= kFlagEntLow;
  if (ent_invalid) flags |= kFlagEntInvalid;
  if (pkt.no_l4) flags |= kFlagNoL4;
  if (!pkt.keyed) flags |= kFlagNotKeyed;
  if (pkt.parse_err) flags |= kFlagParseErr;
  if (pkt.bank) flags |= kFlagBank;

  tree.feat[kFeatLen] = pkt.len;
  tree.feat[kFeatEntropy] = ent_value;
  tree.feat[kFeatSport] = pkt.sport;
  tree.feat[kFeatDport] = pkt.dport;
  tree.feat[kFeatProto] = pkt.proto;
  tree.feat[kFeatPort] = pkt.port;
  tree.seq = pkt.seq;
  tree.entropy = static_cast<uint8_t>(ent_value >> 8);
  tree.bank = pkt.bank;
  tree.bank_valid = pkt.bank_valid;
  next_seq_ = static_cast<uint16_t>(pkt.seq + 1);

  if (!pkt.keyed) {
    cover_.not_keyed++;
    tree.flags = flags;
    tree.feat[kFeatFlags] = flags;
    return result;
  }

  const unsigned set = pkt.set & (sets_ - 1);
  int hit_way = -1;
  for (unsigned w = 0; w < ways_; w++) {
    if (entry(set, w).valid && entry(set, w).tag == pkt.tag) {
      hit_way = static_cast<int>(w);
      break;
    }
  }

  unsigned way;
  if (hit_way >= 0) {
    way = static_cast<unsigned>(hit_way);
    Entry& e = entry(set, way);
    const uint16_t before = e.count;
    const uint32_t idle = pkt.arrival - e.last;
    const uint16_t iat = idle > 0xFFFF ? 0xFFFF : static_cast<uint16_t>(idle);
    const bool exp_phase = before >= (uint32_t{1} << pkt.wexp);
    const int64_t distance = slot - e.writer_slot;

    cover_.hits++;
    if (distance <= 5) cover_.hit_in_flight++;
    if (distance == 1) cover_.hit_next_slot++;
    if (distance == 1 && before == 1) cover_.insert_then_hit++;
    if (exp_phase) cover_.exp_phase++;
    if (idle > 0xFFFF) cover_.iat_saturated++;

    e.stats = alu_update(e.stats, pkt.len, iat, before, pkt.wexp);
    e.count = before == 0xFFFF ? before : static_cast<uint16_t>(before + 1);
    if (e.count == 0xFFFF) cover_.count_saturated++;
    e.last = pkt.arrival;
    e.writer_slot = slot;

    if (exp_phase) flags |= kFlagExpPhase;
    tree.feat[kFeatIat] = iat;
    tree.feat[kFeatCount] = e.count;
    alu_codes(e.stats, tree.feat);
    result.events = kEvtHit;
  } else {
    // Lowest invalid way, else the largest idle time with ties to the lowest way
    int free_way = -1;
    for (unsigned w = 0; w < ways_; w++) {
      if (!entry(set, w).valid) {
        free_way = static_cast<int>(w);
        break;
      }
    }
    if (free_way >= 0) {
      way = static_cast<unsigned>(free_way);
    } else {
      way = 0;
      uint32_t best = pkt.arrival - entry(set, 0).last;
      unsigned ties = 1;
      for (unsigned w = 1; w < ways_; w++) {
        const uint32_t idle = pkt.arrival - entry(set, w).last;
        if (idle > best) {
          best = idle;
          way = w;
          ties = 1;
        } else if (idle == best) {
          ties++;
        }
      }
      if (ties > 1) cover_.victim_tie++;
    }

    Entry& e = entry(set, way);
    const int64_t distance = slot - e.writer_slot;
    cover_.misses++;
    if (e.valid) {
      cover_.miss_evict++;
      if (distance <= 5) cover_.miss_evict_in_flight++;
      if (distance == 1) cover_.miss_evict_next_slot++;
      result.has_export = true;
      result.exp.reason = kReasonEvicted;
      result.exp.flow = flow_index(set, way);
      result.exp.tag = e.tag;
      result.exp.count = e.count;
      result.exp.last = e.last;
      result.exp.stats = e.stats;
      result.exp.op_time = pkt.arrival;
      result.exp.next_seq = next_seq_;
      flags |= kFlagVictim;
      result.events = kEvtNewFlow | kEvtEvicted;
    } else {
      result.occupancy_delta = 1;
      occupancy_++;
      result.events = kEvtNewFlow;
    }

    e.valid = true;
    e.tag = pkt.tag;
    e.count = 1;
    e.last = pkt.arrival;
    e.stats = alu_init(pkt.len);
    e.writer_slot = slot;

    flags |= kFlagNewFlow;
    tree.feat[kFeatCount] = 1;
    alu_codes(e.stats, tree.feat);
  }

  tree.flow = flow_index(set, way);
  tree.flags = flags;
  tree.feat[kFeatFlags] = flags;
  return result;
}

OpResult Model::scan(bool flush, unsigned set, unsigned way, uint32_t now, uint32_t timeout,
                     int64_t slot) {
  OpResult result;
  Entry& e = entry(set, way);
  const bool evict = e.valid && (flush || static_cast<uint32_t>(now - e.last) > timeout);
  if (!evict) return result;

  const int64_t distance = slot - e.writer_slot;
  cover_.scan_evict++;
  if (distance <= 5) cover_.scan_evict_in_flight++;
  if (distance == 1) cover_.scan_evict_next_slot++;
  if (flush) {
    cover_.flushed++;
  } else {
    cover_.aged++;
  }

  result.has_export = true;
  result.exp.reason = flush ? kReasonFlushed : kReasonAged;
  result.exp.flow = flow_index(set, way);
  result.exp.tag = e.tag;
  result.exp.count = e.count;
  result.exp.last = e.last;
  result.exp.stats = e.stats;
  result.exp.op_time = now;
  result.exp.next_seq = next_seq_;
  result.events = flush ? kEvtFlushed : kEvtAged;
  result.occupancy_delta = -1;

  e.valid = false;
  e.writer_slot = slot;
  occupancy_--;
  return result;
}

}  // namespace pipe_model
