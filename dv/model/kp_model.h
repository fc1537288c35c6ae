#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <string>
#include <vector>

namespace kp {

// GEOMETRY
constexpr unsigned kSubTables = 2;
constexpr unsigned kSets = 2048;  // sets of one sub-table
constexpr unsigned kSetBits = 11;
constexpr unsigned kWays = 6;
constexpr unsigned kContexts = kSubTables * kSets * kWays;
constexpr unsigned kClasses = 16;
constexpr unsigned kProfiles = 16;
constexpr unsigned kMaxLength = 16383;
constexpr unsigned kTatShift = 6;  // TAT units of 1/64 ns

// REGISTER OFFSETS
enum Register : uint16_t {
  kRegId = 0x000,
  kRegCtrl = 0x004,
  kRegStatus = 0x008,
  kRegMaxTol = 0x00C,
  kRegClass = 0x040,
  kRegProfT = 0x080,
  kRegProfTol = 0x084,
  kRegPktsGreen = 0x100,  // counters: low word, high word 4 above
  kRegPktsYellow = 0x108,
  kRegPktsRed = 0x110,
  kRegBytesGreen = 0x118,
  kRegBytesYellow = 0x120,
  kRegBytesRed = 0x128,
  kRegDropRed = 0x130,
  kRegDropPace = 0x138,
  kRegShared = 0x140,
  kRegUnmetered = 0x148,
  kRegNotKeyed = 0x150,
  kRegInStalls = 0x158,
  kRegScrubInv = 0x160,
  kRegTimeSteps = 0x168,
  kRegLenSat = 0x170,
  kRegPvdOut = 0x178,
};

constexpr uint16_t kCounterStride = 8;
constexpr uint16_t kCounterHigh = 4;

constexpr uint32_t kIdValue = 0x4B500101;
constexpr uint32_t kStatusInitDone = 1u << 0;
constexpr uint32_t kStatusStepBusy = 1u << 1;
constexpr uint64_t kStepForwardLimit = uint64_t(1) << 29;
constexpr unsigned kMaxTolSettle = 16;

// ENCODINGS
struct ClassEntry {
  unsigned a_prof = 0;
  bool a_en = false;
  unsigned b_prof = 0;
  bool b_en = false;
  bool b_pacer = false;
  bool red_drop = false;

  uint32_t word() const;
  static ClassEntry from_word(uint32_t word);
};

// Byte time word: MAN in bits 15:0, EXP in bits 20:16
uint32_t byte_time(unsigned mantissa, unsigned exponent);
// Increment of a frame of `length` bytes in TAT units, ties rounded up
uint64_t increment(unsigned length, uint32_t byte_time_word);
// False when 16383 * T + tolerance reaches 2^32 ns
bool profile_in_range(uint32_t byte_time_word, uint32_t tolerance);

enum class Colour : uint8_t { green = 0, yellow = 1, red = 2 };
enum class Cause : uint8_t { none = 0, red = 1, pace = 2 };

// EXTENDED VERDICT
struct Extended {
  uint64_t verdict = 0;
  Colour colour = Colour::green;
  bool drop = false;
  Cause cause = Cause::none;
  bool a_applied = false;
  bool b_applied = false;
  bool pacer = false;
  bool shared = false;
  bool not_keyed = false;
  bool length_saturated = false;
  uint32_t delay = 0;
  unsigned length = 0;

  std::array<uint64_t, 2> pack() const;
  static Extended unpack(const std::array<uint64_t, 2> &words);
  std::string text() const;
};

// Frame as the engine sees it at its last beat
struct Record {
  uint64_t id = 0;
  unsigned length = 0;
  bool saturated = false;
  bool keyed = false;
  std::array<uint16_t, kSubTables> sets{};  // candidate set of each sub-table
  uint32_t tag = 0;
  uint64_t now = 0;    // TAT units, not wrapped
  uint64_t epoch = 0;  // time steps seen before the first beat
  bool unsure = false; // first beat in the cycle of a time step
  bool key_open = false;  // keep fault where the parser may or may not have formed its record
};

// Length, key, set and tag of one frame. `bytes` holds the frame up to its
// last kept lane, so its size is the unsaturated length. keep_fault_beat is
// the first beat with an illegal keep value, or -1.
Record make_record(const std::vector<uint8_t> &bytes, uint8_t tuser, uint32_t ctrl,
                   uint64_t time_ns, int keep_fault_beat = -1);

// TAT units of a first-beat time. Values are kept unwrapped, so a difference
// is the signed 46-bit difference of the hardware while both lie in range.
inline uint64_t tat_units(uint64_t time_ns) { return time_ns << kTatShift; }

struct Profile {
  uint32_t byte_time = 0;
  uint32_t tolerance = 0;
};

struct Context {
  bool valid = false;
  uint32_t tag = 0;
  uint64_t tat_a = 0;
  uint64_t tat_b = 0;
};

// Where a flow's entry sits
struct Place {
  unsigned sub_table = 0;
  unsigned set = 0;
  unsigned way = 0;
};

// Position of a way in the scrub order, 6 x (2,048 x sub-table + set) + way
inline unsigned scrub_index(unsigned sub_table, unsigned set, unsigned way) {
  return (sub_table * kSets + set) * kWays + way;
}

// Metering inputs fixed at verdict acceptance
struct Snapshot {
  ClassEntry entry;
  Profile a;
  Profile b;
};

struct ApbAnswer {
  uint32_t data = 0;
  uint32_t mask = 0xFFFFFFFF;  // bits of data that are known
  bool slverr = false;
};

enum Counter : unsigned {
  kPktsGreen,
  kPktsYellow,
  kPktsRed,
  kBytesGreen,
  kBytesYellow,
  kBytesRed,
  kDropRed,
  kDropPace,
  kShared,
  kUnmetered,
  kNotKeyed,
  kInStalls,
  kScrubInv,
  kTimeSteps,
  kLenSat,
  kPvdOut,
  kCounters
};

// TRANSACTION MODEL
//
// Calls follow the cycle order of the ports. Within one cycle the harness
// reports first beats and verdict acceptances before the APB access that
// completes in that cycle, so both see the registers from before the access.
class Engine {
 public:
  Engine() { reset(); }

  void reset();

  // s_pkt
  void first_beat(uint64_t time_ns);
  // Last beat: frame bytes up to the last kept lane and the first beat's TUSER
  void last_beat(const std::vector<uint8_t> &bytes, uint8_t tuser, int keep_fault_beat = -1);
  bool last_key_open() const { return last_key_open_; }
  // s_vrd: meters the oldest complete record. Empty when none is waiting.
  std::optional<Extended> verdict(uint64_t data);

  // A time step seen at time_ns_i: frames whose first beat came before or
  // in this cycle are metered on the old table, later ones on a cleared one.
  // A first beat in the jump cycle may find its context scrubbed or not, so
  // its colour, drop, delay and shared flag are left open.
  void time_step(unsigned unsure_frames);
  bool last_unsure() const { return last_unsure_; }
  // The observed outcome of an open packet replaces the model's in the counters
  void settle(const Extended &expected, const Extended &observed);

  // APB, at the cycle its access phase completes
  // A low-word read latches the high word, and a low-word write stores the
  // latch above the written word. A count read or written while events may
  // still be on their way is left open.
  ApbAnswer apb_read(uint16_t addr, uint64_t cycle, bool counters_settled);
  bool apb_write(uint16_t addr, uint32_t data, uint8_t strb, uint64_t cycle, bool counters_settled = true);

  // A whole scrub pass whose visits all saw t_ref at or after t_ref_ns:
  // every context whose TATs are at or below t_ref minus the largest
  // tolerance is invalid afterwards. The harness calls it only where the
  // specification fixes that every visit took place.
  void scrub_pass(uint64_t t_ref_ns);

  // Counts only the harness can see
  void add_in_stall() { ++counters_[kInStalls]; }
  void add_pvd_out() { ++counters_[kPvdOut]; }

  // Serial metering of one record, public for the self-test
  Extended meter(const Record &record, uint64_t verdict_data, const Snapshot &snapshot);
  Snapshot snapshot(uint64_t verdict_data) const;

  // State
  // Register value: the events and the offset of the last write
  uint64_t counter(Counter which) const { return counters_[which] + counter_base_[which]; }
  uint64_t counter_base(Counter which) const { return counter_base_[which]; }
  bool counter_open(Counter which) const { return counter_open_[which]; }
  uint64_t contexts_started() const { return contexts_started_; }
  // Context writes; a scrubbed context is valid again only after one of these
  uint64_t context_writes() const { return context_writes_; }
  const Context &way(unsigned sub_table, unsigned set, unsigned way) const {
    return table_[scrub_index(sub_table, set, way)];
  }
  // Valid ways of a set that hold debt at `now` (TAT units)
  unsigned busy_ways(unsigned sub_table, unsigned set, uint64_t now) const;
  // The busy way a keyed record would hit, if any
  std::optional<Place> find(const Record &record) const;
  const Context &pair(unsigned cls) const { return shared_[cls]; }
  const Profile &profile(unsigned index) const { return profiles_[index]; }
  const ClassEntry &class_entry(unsigned cls) const { return classes_[cls]; }
  uint32_t ctrl() const { return ctrl_; }
  size_t records_waiting() const { return records_.size(); }
  bool frame_open() const { return open_.has_value(); }
  uint32_t max_tolerance() const;
  uint64_t packets() const { return next_id_; }

  static bool mapped(uint16_t addr);
  static bool read_only(uint16_t addr);

 private:
  struct Open {
    uint64_t time_ns = 0;
    uint32_t ctrl = 0;
    uint64_t epoch = 0;
    bool unsure = false;
  };

  void clear_table();
  Context *candidate(unsigned sub_table, const Record &record) {
    return &table_[scrub_index(sub_table, record.sets[sub_table], 0)];
  }
  Context *lookup(const Record &record, bool &shared, bool &fresh);

  // registers
  uint32_t ctrl_ = 0;
  std::array<ClassEntry, kClasses> classes_{};
  std::array<Profile, kProfiles> profiles_{};
  std::array<uint32_t, kProfiles> shadow_{};
  uint64_t commit_cycle_ = 0;
  uint32_t max_tol_before_ = 0;
  bool committed_ = false;

  // packets
  std::optional<Open> open_;
  std::deque<Record> records_;
  uint64_t next_id_ = 0;
  bool last_unsure_ = false;
  bool last_key_open_ = false;
  uint64_t epoch_ = 0;        // time steps seen at the ports
  uint64_t table_epoch_ = 0;  // time steps applied to the table

  // state
  std::vector<Context> table_;
  std::array<Context, kClasses> shared_{};
  std::array<uint64_t, kCounters> counters_{};
  std::array<uint64_t, kCounters> counter_base_{};
  std::array<bool, kCounters> counter_open_{};
  uint32_t latch_ = 0;
  bool latch_known_ = true;
  uint64_t contexts_started_ = 0;
  uint64_t context_writes_ = 0;
};

}  // namespace kp
