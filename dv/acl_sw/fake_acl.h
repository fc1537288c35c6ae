#pragma once

#include <array>
#include <cstdint>
#include <optional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "ka_model.h"
#include "kt_acl_driver.h"

// Register model of the ACL for driver tests. It keeps the memories and the
// committed program, and records every write that breaks the slot reuse rule
// of the specification or a commit that reaches a row not written since reset.
class FakeAcl : public KtAclBus {
 public:
  explicit FakeAcl(uint64_t seed) : rng_(seed) { reset(); }

  uint32_t read32(uint32_t offset) override;
  bool write32(uint32_t offset, uint32_t value) override;

  // Reset of the block: memories keep (or scramble) their contents
  void reset();
  // A reset before the n-th write from now
  void reset_after(unsigned writes) { reset_countdown_ = int(writes); }
  // STATUS shows OLD_LIVE set for up to this many reads after a commit
  void set_old_live_reads(unsigned reads) { old_live_limit_ = reads; }

  // Winner among the candidates of the two walks over the committed program,
  // or nothing on a miss. Sets `error` when a walk meets an illegal row.
  struct Hit {
    uint16_t priority = 0;
    uint16_t rule_id = 0;
    uint8_t action = 0;
  };
  std::optional<Hit> lookup(const ka::Key &key, bool &error) const;
  uint8_t miss_action() const { return committed_defaults_[0]; }

  const std::vector<std::string> &violations() const { return violations_; }
  uint64_t writes() const { return writes_; }
  uint64_t status_reads() const { return status_reads_; }
  uint64_t commits() const { return commits_; }
  uint64_t old_live_seen() const { return old_live_seen_; }

 private:
  using NodeRef = std::pair<unsigned, unsigned>;  // level, index

  void commit();
  void reach(uint64_t word, unsigned level, unsigned tree, std::set<NodeRef> &nodes, std::set<unsigned> &slots);
  void violation(const std::string &text);

  std::mt19937_64 rng_;

  // registers
  uint32_t ctrl_ = 0;
  uint32_t quota_ = 0;
  std::array<uint32_t, 3> actions_{};
  std::array<uint32_t, 2> root_lo_{};
  std::array<uint64_t, 2> root_shadow_{};
  uint32_t root_lo_staged_[2] = {0, 0};
  uint32_t node_index_ = 0;
  uint32_t node_lo_ = 0;
  uint32_t node_hi_ = 0;
  uint32_t rule_slot_ = 0;
  std::array<uint32_t, 14> rule_words_{};

  // committed program
  std::array<uint64_t, 2> roots_{};
  std::array<unsigned, 2> committed_quota_{};
  std::array<uint8_t, 3> committed_defaults_{};
  uint8_t generation_ = 0;
  bool programmed_ = false;

  // memories, and whether each row was written since reset
  std::vector<std::vector<uint64_t>> nodes_;
  std::vector<std::vector<bool>> node_written_;
  std::vector<std::array<uint32_t, 14>> rules_;
  std::vector<bool> rule_written_;

  // rows the live and the previous program reach
  std::set<NodeRef> live_nodes_;
  std::set<unsigned> live_slots_;
  std::set<NodeRef> old_nodes_;
  std::set<unsigned> old_slots_;
  unsigned old_live_left_ = 0;
  unsigned old_live_limit_ = 3;

  int reset_countdown_ = -1;
  std::vector<std::string> violations_;
  uint64_t writes_ = 0;
  uint64_t status_reads_ = 0;
  uint64_t commits_ = 0;
  uint64_t old_live_seen_ = 0;
};
