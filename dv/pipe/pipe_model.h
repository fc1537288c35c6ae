#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace pipe_model {

constexpr uint64_t kMeanMask = (uint64_t{1} << 33) - 1;
constexpr uint32_t kVarMask = (uint32_t{1} << 26) - 1;
constexpr unsigned kFeatures = 16;
constexpr unsigned kWayBits = 2;  // way field of a flow index

enum Feature : unsigned {
  kFeatLen = 0,
  kFeatIat = 1,
  kFeatCount = 2,
  kFeatLenMean = 3,
  kFeatLenVar = 4,
  kFeatIatMean = 5,
  kFeatIatVar = 6,
  kFeatEntropy = 7,
  kFeatSport = 8,
  kFeatDport = 9,
  kFeatProto = 10,
  kFeatPort = 11,
  kFeatFlags = 12,
};

enum Flag : uint16_t {
  kFlagNewFlow = 1 << 0,
  kFlagVictim = 1 << 1,
  kFlagExpPhase = 1 << 2,
  kFlagEntLow = 1 << 3,
  kFlagEntInvalid = 1 << 4,
  kFlagNoL4 = 1 << 5,
  kFlagNotKeyed = 1 << 6,
  kFlagParseErr = 1 << 7,
  kFlagBank = 1 << 8,
};

enum Event : unsigned {
  kEvtHit = 1 << 0,
  kEvtNewFlow = 1 << 1,
  kEvtEvicted = 1 << 2,
  kEvtAged = 1 << 3,
  kEvtFlushed = 1 << 4,
};

enum Reason : unsigned { kReasonEvicted = 1, kReasonAged = 2, kReasonFlushed = 3 };

struct Stats {
  uint64_t len_mean = 0;
  uint32_t len_var = 0;
  uint64_t iat_mean = 0;
  uint32_t iat_var = 0;
  bool operator==(const Stats& other) const {
    return len_mean == other.len_mean && len_var == other.len_var &&
           iat_mean == other.iat_mean && iat_var == other.iat_var;
  }
};

struct Packet {
  uint16_t seq = 0;
  uint8_t port = 0;
  bool keyed = true;
  bool no_l4 = false;
  bool parse_err = false;
  uint32_t set = 0;
  uint32_t tag = 0;
  uint8_t proto = 0;
  uint16_t sport = 0;
  uint16_t dport = 0;
  uint16_t len = 0;
  uint32_t arrival = 0;
  uint16_t pay_word = 0;
  uint8_t pay_bytes = 0;
  uint16_t ent_thr = 0;
  uint8_t wexp = 8;
  bool bank = false;
  bool bank_valid = false;
};

struct TreeRecord {
  std::array<uint16_t, kFeatures> feat{};
  uint32_t flow = 0;
  uint16_t seq = 0;
  uint8_t entropy = 0;
  uint16_t flags = 0;
  bool bank = false;
  bool bank_valid = false;
};

struct ExportRecord {
  unsigned reason = 0;
  uint32_t flow = 0;
  uint32_t tag = 0;
  uint16_t count = 0;
  uint32_t last = 0;
  Stats stats;
  uint32_t op_time = 0;
  uint16_t next_seq = 0;
};

// What one op must produce at its writeback
struct OpResult {
  bool has_tree = false;
  TreeRecord tree;
  bool has_export = false;
  ExportRecord exp;
  unsigned events = 0;
  int occupancy_delta = 0;
};

// Cases the stimulus must reach, counted in issue order
struct Cover {
  uint64_t hits = 0;
  uint64_t hit_in_flight = 0;  // newest writer of the way still in flight
  uint64_t hit_next_slot = 0;  // written by the op one slot ahead
  uint64_t insert_then_hit = 0;  // second packet of a new flow right behind
  uint64_t misses = 0;
  uint64_t miss_evict = 0;
  uint64_t miss_evict_in_flight = 0;
  uint64_t miss_evict_next_slot = 0;
  uint64_t scan_evict = 0;
  uint64_t scan_evict_in_flight = 0;
  uint64_t scan_evict_next_slot = 0;
  uint64_t aged = 0;
  uint64_t flushed = 0;
  uint64_t count_saturated = 0;
  uint64_t exp_phase = 0;
  uint64_t iat_saturated = 0;
  uint64_t not_keyed = 0;
  uint64_t victim_tie = 0;  // several ways share the largest idle time
};

class Model {
 public:
  Model(unsigned sets, unsigned ways);

  void reset();
  OpResult packet(const Packet& pkt, int64_t slot);
  OpResult scan(bool flush, unsigned set, unsigned way, uint32_t now, uint32_t timeout,
                int64_t slot);

  unsigned occupancy() const { return occupancy_; }
  unsigned sets() const { return sets_; }
  unsigned ways() const { return ways_; }
  const Cover& cover() const { return cover_; }
  void clear_cover() { cover_ = Cover{}; }

 private:
  struct Entry {
    bool valid = false;
    uint32_t tag = 0;
    uint16_t count = 0;
    uint32_t last = 0;
    Stats stats;
    int64_t writer_slot = -1000;
  };

  Entry& entry(unsigned set, unsigned way) { return table_[set * ways_ + way]; }
  static uint32_t flow_index(unsigned set, unsigned way) { return (set << kWayBits) | way; }

  unsigned sets_;
  unsigned ways_;
  std::vector<Entry> table_;
  unsigned occupancy_ = 0;
  uint16_t next_seq_ = 0;
  Cover cover_;
};

// The testbench ALU stand-in, mirrored
Stats alu_update(const Stats& prior, uint16_t len, uint16_t iat, uint16_t count, uint8_t wexp);
Stats alu_init(uint16_t len);
void alu_codes(const Stats& stats, std::array<uint16_t, kFeatures>& feat);

}  // namespace pipe_model
