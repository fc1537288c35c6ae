#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <optional>
#include <string>
#include <vector>

namespace kt {

// GEOMETRY
constexpr unsigned kSets = 2048;
constexpr unsigned kWays = 4;
constexpr unsigned kPairs = kSets * kWays;
constexpr unsigned kNodes = 255;
constexpr unsigned kLevels = 8;
constexpr unsigned kWindowBytes = 32;
constexpr unsigned kKeyBytes = 38;
constexpr unsigned kBeatBytes = 32;
constexpr unsigned kFeatures = 16;

// REGISTER OFFSETS
enum RegisterOffset : uint16_t {
  kRegId = 0x000,
  kRegCtrl = 0x004,
  kRegEntThr = 0x008,
  kRegTscale = 0x00C,
  kRegAgeTimeout = 0x010,
  kRegAgeInterval = 0x014,
  kRegCmd = 0x018,
  kRegStatus = 0x01C,
  kRegOccupancy = 0x020,
  kRegInflight = 0x024,
  kRegRxPkts = 0x100,  // counters: low word, high word 4 above
  kRegRxPort0 = 0x108,
  kRegRxStalls = 0x128,
  kRegNotKeyed = 0x130,
  kRegNoL4 = 0x138,
  kRegParseErr = 0x140,
  kRegLateKeep = 0x148,
  kRegLenSat = 0x150,
  kRegHits = 0x158,
  kRegNewFlows = 0x160,
  kRegEvicted = 0x168,
  kRegAged = 0x170,
  kRegFlushed = 0x178,
  kRegEntLow = 0x180,
  kRegVerdicts = 0x188,
  kRegExports = 0x190,
  kRegNode = 0x400,
};

constexpr unsigned kCounters = 19;
constexpr uint16_t kCounterStride = 8;
constexpr uint16_t kCounterHigh = 4;

constexpr uint32_t kIdValue = 0x4B540100;
constexpr uint32_t kCtrlReset = 0x00000A80;

enum class ExportReason : uint8_t { evicted = 1, aged = 2, flushed = 3 };

// FLOW STATE
// Means are u16.17 (33 bits). Variances are {exponent[25:20], mantissa[19:0]}.
struct Stats {
  uint64_t len_mean = 0;
  uint32_t len_var = 0;
  uint64_t iat_mean = 0;
  uint32_t iat_var = 0;
  bool operator==(const Stats &other) const;
  bool operator!=(const Stats &other) const { return !(*this == other); }
};

// Same algorithm in double precision, for the accuracy checks
struct StatsReal {
  double len_mean = 0;
  double len_var = 0;
  double iat_mean = 0;
  double iat_var = 0;
};

struct Entry {
  bool valid = false;
  uint32_t tag = 0;
  uint16_t count = 0;
  uint32_t last = 0;
  Stats stats;
  StatsReal real;  // not part of the hardware state
};

// Configuration sampled at first-beat acceptance
struct PacketConfig {
  bool port_mode = false;
  bool key_v6 = false;
  uint8_t ent_m = 0;
  uint8_t ent_n = 8;
  uint8_t wexp = 10;
  uint16_t ent_thr = 0;
  uint8_t tscale = 0;
  uint8_t bank = 0;
  bool bank_valid = false;
};

// PARSER RESULT
struct Parsed {
  // headers found
  unsigned vlans = 0;
  uint16_t ethertype = 0;  // after the VLAN tags
  bool ip4 = false;        // ethertype and version agree, header complete
  bool ip6 = false;
  bool tcp = false;  // complete, valid L4 header
  bool udp = false;
  bool fragment = false;  // IPv4 with a non-zero fragment offset

  // classes
  bool keyed = false;
  bool no_l4 = false;
  bool parse_error = false;

  // fields, zero where the header is absent
  uint8_t port = 0;      // ingress port as used in the key
  uint8_t protocol = 0;  // IPv4 protocol or IPv6 next header
  std::array<uint8_t, 16> source{};
  std::array<uint8_t, 16> destination{};
  uint16_t sport = 0;
  uint16_t dport = 0;

  // key, set, tag
  std::array<uint8_t, kKeyBytes> key{};
  uint32_t crc32 = 0;
  uint32_t crc32c = 0;
  uint16_t set = 0;
  uint32_t tag = 0;

  // length sample
  uint16_t length = 0;
  bool length_saturated = false;

  // payload window
  unsigned payload_offset = 0;  // frame offset of payload byte 0, 0 without L4
  unsigned l4_payload_length = 0;
  unsigned pay_bytes = 0;
  std::array<uint8_t, kWindowBytes> payload{};  // zero past pay_bytes

  // beat at which the record is formed; earliest and latest reading
  unsigned record_beat_min = 0;
  unsigned record_beat_max = 0;

  bool keep_fault_early = false;  // the fault beat is at or before record_beat_min
  bool keep_fault_late = false;   // the fault beat is after record_beat_max
  bool keep_fault_unsure = false; // the fault beat lies between both readings
};

// Parse one frame. keep_fault_beat is -1 when every keep value is legal.
Parsed parse_frame(const std::vector<uint8_t> &frame, int keep_fault_beat, uint8_t tuser,
                   bool port_mode, bool key_v6);

uint32_t crc32(const uint8_t *data, size_t length);
uint32_t crc32c(const uint8_t *data, size_t length);

// RECORDS
struct Verdict {
  uint16_t flow = 0;
  uint8_t cls = 0;
  uint8_t action = 0;
  uint8_t entropy = 0;
  uint16_t seq = 0;
  bool new_flow = false;
  bool victim = false;
  bool exp_phase = false;
  bool entropy_low = false;
  bool entropy_invalid = false;
  bool no_l4 = false;
  bool not_keyed = false;
  bool parse_error = false;
  uint8_t bank = 0;
  bool no_program = false;

  uint64_t pack() const;
  static Verdict unpack(uint64_t data);
  uint16_t flag_feature() const;  // verdict bits 51:43 as tree feature 12
};

// 256-bit record as four words, word 0 holds bits 63:0
using Wide = std::array<uint64_t, 4>;

struct ExportRecord {
  ExportReason reason = ExportReason::evicted;
  uint16_t flow = 0;
  uint32_t tag = 0;
  uint16_t count = 0;
  uint32_t last = 0;
  Stats stats;
  uint32_t op_time = 0;
  uint16_t next_seq = 0;

  Wide pack() const;
  static ExportRecord unpack(const Wide &data);
  bool operator==(const ExportRecord &other) const;
  std::string text() const;
};

// Expected verdict of one packet. Compare (observed & mask) with (data & mask).
struct ExpectedVerdict {
  uint64_t id = 0;  // absolute packet number since reset, seq is its low 16 bits
  uint64_t data = 0;
  uint64_t mask = ~uint64_t(0);
  Verdict fields;
  std::array<uint16_t, kFeatures> features{};
  std::optional<ExportRecord> eviction;  // export expected from this packet's miss
};

// APB response. slverr_known is false where the specification allows both
// answers at this point; data_mask marks the bits of data that are known.
struct ApbResult {
  uint32_t data = 0;
  uint32_t data_mask = 0xFFFFFFFF;
  bool slverr = false;
  bool slverr_known = true;
};

// TREE NODE WORD
struct Node {
  bool leaf = false;
  uint8_t fsel = 0;
  uint16_t thr = 0;
  uint32_t word() const;
  static Node from_word(uint32_t word);
};

// Walk one bank. Returns false when the walk reads a node never written.
struct TreeResult {
  uint8_t cls = 0;
  uint8_t action = 0;
  bool known = true;
  std::vector<uint8_t> path;  // heap indices visited
};
TreeResult tree_walk(const std::array<Node, kNodes> &bank, const std::array<bool, kNodes> &written,
                     const std::array<uint16_t, kFeatures> &features);

// TRANSACTION MODEL
//
// Calls are made in cycle order. Within one cycle, packet() for a first beat
// accepted in that cycle is called before apb_read/apb_write of that cycle.
// The packet sees the old register values, no register shows the packet yet,
// and a TSCALE write finds the first beat it must never meet.
class Model {
 public:
  Model();  // power-up, node words undefined

  // Reset released: the block leaves reset in this cycle. Node words survive.
  void reset(uint64_t cycle);

  // Timing allowances the specification leaves open (cycles)
  void set_settle_cycles(unsigned cycles);      // counter increment after its event
  void set_min_flight_cycles(unsigned cycles);  // a packet surely in flight after first beat
  void set_scanner_slack(unsigned cycles);      // scanner ops after aging is turned off

  // APB
  ApbResult apb_read(uint16_t addr, uint64_t cycle);
  ApbResult apb_write(uint16_t addr, uint32_t data, uint8_t strb, uint64_t cycle);
  // After an apb_write whose slverr was not known: the response the DUT gave
  void apb_resolve(bool observed_slverr);
  // Facts read from STATUS that resolve open windows (sweep end, flush end)
  void observe_status(uint32_t observed, uint64_t cycle);

  // Receive side: first beat accepted with the whole frame known
  uint64_t packet(const std::vector<uint8_t> &frame, int keep_fault_beat, uint8_t tuser,
                  uint64_t time_ns, uint64_t cycle);
  void last_beat(uint64_t cycle);  // TLAST beat accepted, frames in order
  void rx_stall_cycle(uint64_t cycle);  // a cycle counted by RX_STALLS
  // Without its cycle a stall cannot be placed, so RX_STALLS reads stay unknown
  void rx_stall_cycle() { ++stalls_unplaced_; }

  // Observed outputs. The model places scanner exports at their next_seq,
  // applies the table serially, and compares. Mismatches go to errors().
  void observe_verdict(uint64_t data, uint64_t cycle);
  void observe_export(const Wide &data, uint64_t cycle, uint64_t time_ns);
  // Outputs quiet: resolve and check everything still pending
  void drain(uint64_t cycle);

  // Low-level operation order, for directed tests that place scanner ops
  // themselves. Do not mix with observe_verdict/observe_export.
  // Apply the oldest unapplied packet. The observed verdict, when given,
  // settles a keep fault the specification lets fall either side of the record.
  ExpectedVerdict next_verdict(std::optional<uint64_t> observed = std::nullopt);

  // Apply an aged or flushed export observed at the DUT, after the packets
  // before its next_seq. Returns an empty string when it is consistent.
  std::string apply_scanner_export(const ExportRecord &record, uint64_t cycle = 0,
                                   uint64_t time_ns = 0);

  // Results
  const std::vector<std::string> &errors() const { return errors_; }
  void on_error(std::function<void(const std::string &)> callback) { error_callback_ = callback; }
  uint64_t verdicts_checked() const { return verdicts_checked_; }
  uint64_t exports_checked() const { return exports_checked_; }
  // Observed verdicts a reset left unchecked, because a lost scanner export may precede them
  uint64_t verdicts_unchecked() const { return verdicts_unchecked_; }

  // State
  const Entry &entry(unsigned flow) const { return table_[flow]; }
  unsigned occupancy() const;
  uint64_t packets_accepted() const { return packets_.size() + packet_base_; }
  uint64_t packets_applied() const { return applied_; }
  const PacketConfig &config() const { return config_; }
  const Parsed &parsed(uint64_t id) const;
  const std::vector<ExpectedVerdict> &history() const { return history_; }
  void keep_history(bool on) { keep_history_ = on; }

  // Parse without state, for the 5-tuple cross-check
  static Parsed parse_only(const std::vector<uint8_t> &frame, uint8_t tuser = 0,
                           bool port_mode = false, bool key_v6 = false);

 private:
  struct Range {
    uint64_t lo = 0;
    uint64_t hi = 0;
    void add(bool sure, bool maybe) {
      lo += sure;
      hi += sure || maybe;
    }
  };

  enum Counter : unsigned {
    kRx,
    kPort0,
    kPort1,
    kPort2,
    kPort3,
    kNotKeyed,
    kNoL4,
    kParseErr,
    kLateKeep,
    kLenSat,
    kHits,
    kNewFlows,
    kEvicted,
    kEntLow,
    kVerdictsSent,
    kPacketCounters
  };

  struct BankImage {
    std::array<Node, kNodes> nodes{};
    std::array<bool, kNodes> written{};
  };

  struct Packet {
    uint64_t id = 0;
    Parsed parsed;
    PacketConfig config;
    std::shared_ptr<const BankImage> program;
    uint8_t tuser = 0;
    uint32_t arrival = 0;
    uint64_t first_cycle = 0;
    std::optional<uint64_t> last_cycle;
    std::optional<uint64_t> verdict_cycle;
    std::optional<uint64_t> export_cycle;
    std::optional<uint64_t> observed;
    std::optional<ExpectedVerdict> expected;
    bool applied = false;
    bool returned = false;
    bool keep_early = false;  // keep fault taken as a parse error
    bool keep_late = false;   // keep fault counted by LATE_KEEP
    std::array<uint8_t, kPacketCounters> counts{};  // increments once applied
  };

  struct PendingWrite {
    uint16_t addr = 0;
    uint32_t data = 0;
    uint64_t cycle = 0;
  };

  struct FlushWalk {
    uint64_t start_cycle = 0;
    std::optional<uint64_t> end_cycle;
    int last_pair = -1;
    std::vector<uint8_t> clear;  // pair invalid at some point since the last export
  };

  struct ObservedExport {
    ExportRecord record;
    uint64_t cycle = 0;
    uint64_t time_ns = 0;
  };

  enum class Tri : uint8_t { no, yes, unknown };

  // packets
  Packet &packet_at(uint64_t id);
  const Packet &packet_at(uint64_t id) const;
  bool settled(const Packet &packet, uint64_t cycle) const;
  bool in_flight_surely(const Packet &packet, uint64_t cycle) const;
  bool in_flight_maybe(const Packet &packet, uint64_t cycle) const;
  void decide_keep_fault(Packet &packet);
  void apply_packet(Packet &packet);
  void compare_verdict(Packet &packet);
  void trim_packets();

  // operation order
  bool scanner_active_between(uint64_t from, uint64_t to) const;
  bool scanner_quiet(uint64_t cycle) const;
  void scanner_activity(uint64_t cycle);
  bool safe_to_apply(const Packet &packet) const;
  void advance();
  uint64_t absolute_seq(uint16_t seq16) const;
  void apply_until(uint64_t id);
  void match_eviction(const ExportRecord &record, uint64_t packet_id, uint64_t cycle);
  void missing_evictions_before(uint64_t id);
  std::string check_scanner(const ExportRecord &record, uint64_t position, uint64_t cycle,
                            uint64_t time_ns);
  void apply_scanner(const ExportRecord &record, uint64_t cycle, uint64_t time_ns);
  void flush_export(unsigned pair);
  void flush_final_check(FlushWalk &walk);
  void flush_ended(uint64_t cycle);

  // registers
  bool addr_mapped(uint16_t addr) const;
  bool addr_read_only(uint16_t addr) const;
  Tri shadow_busy(uint64_t cycle) const;
  Tri block_idle(uint64_t cycle) const;
  Tri flush_busy(uint64_t cycle) const;
  Tri init_done(uint64_t cycle) const;
  Range inflight(unsigned bank, uint64_t cycle) const;
  Range packet_counter(Counter counter, uint64_t cycle) const;
  Range counter_events(unsigned index, uint64_t cycle, bool &open) const;
  Range counter_value(unsigned index, uint64_t cycle, bool &open) const;
  ApbResult read_register(uint16_t addr, uint64_t cycle) const;
  void perform_write(const PendingWrite &write);
  uint32_t ctrl_word() const;

  void error(const std::string &message);
  void see_cycle(uint64_t cycle);

  // registers
  PacketConfig config_;
  uint32_t age_timeout_ = 0xFFFFFFFF;
  uint32_t age_interval_ = 0;
  std::vector<std::pair<uint64_t, uint32_t>> age_timeout_history_;
  uint8_t active_bank_ = 0;
  std::array<bool, 2> bank_valid_{};
  std::array<std::shared_ptr<BankImage>, 2> banks_;
  std::optional<PendingWrite> pending_write_;

  // reset and sweep
  uint64_t reset_cycle_ = 0;
  std::optional<uint64_t> sweep_done_cycle_;
  uint64_t now_ = 0;

  // scanner activity, as closed cycle intervals; the open one has no end yet
  std::vector<std::pair<uint64_t, uint64_t>> scanner_intervals_;
  std::optional<uint64_t> scanner_open_;
  uint64_t quiet_point_ = 0;  // every export from before this cycle has been observed
  std::deque<FlushWalk> walks_;

  // counters
  std::array<uint64_t, kPacketCounters> totals_lo_{};  // trimmed packets
  std::array<uint64_t, kPacketCounters> totals_hi_{};
  std::vector<uint64_t> stall_cycles_;
  uint64_t stalls_unplaced_ = 0;
  std::vector<uint64_t> export_cycles_;
  uint64_t aged_ = 0;
  uint64_t flushed_ = 0;
  uint64_t last_scanner_export_cycle_ = 0;

  // A written count goes on from the written value by the events counted
  // after the write, which is bounded by the event range at the write
  struct CounterWrite {
    bool active = false;
    bool open = false;  // the latch or the event count at the write was unknown
    uint64_t value = 0;
    Range at_write;
  };
  std::array<CounterWrite, kCounters> counter_writes_{};
  uint32_t latch_ = 0;  // high word of the last low-word read or high-word write
  bool latch_known_ = true;

  // table
  std::array<Entry, kPairs> table_{};
  uint64_t dither_ = 0;  // rounding generator of the statistics, one step per update

  // packets, oldest first, packet_base_ is the id of packets_.front()
  std::deque<Packet> packets_;
  std::vector<uint32_t> arrivals_;
  std::vector<uint64_t> first_cycles_;
  uint64_t packet_base_ = 0;
  uint64_t applied_ = 0;
  uint64_t returned_ = 0;
  uint64_t verdicts_observed_ = 0;
  uint64_t last_beats_ = 0;
  uint64_t horizon_ = 0;  // packets below this id have no unseen scanner op before them
  bool observing_ = false;

  struct PendingEviction {
    uint64_t id = 0;
    ExportRecord record;
  };
  std::deque<PendingEviction> evictions_expected_;

  // timing allowances
  unsigned settle_cycles_ = 4;
  unsigned min_flight_cycles_ = 1;
  unsigned scanner_slack_ = 2048;

  // results
  std::vector<std::string> errors_;
  std::function<void(const std::string &)> error_callback_;
  uint64_t verdicts_checked_ = 0;
  uint64_t exports_checked_ = 0;
  uint64_t verdicts_unchecked_ = 0;
  std::vector<ExpectedVerdict> history_;
  bool keep_history_ = false;
};

}  // namespace kt
