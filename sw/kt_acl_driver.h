#ifndef KT_ACL_DRIVER_H
#define KT_ACL_DRIVER_H

#include <array>
#include <cstdint>
#include <optional>
#include <string>
#include <vector>

#include "kt_acl_alloc.h"
#include "kt_acl_compile.h"
#include "kt_acl_rule.h"

struct KtAclDefaults {
  uint8_t miss = 0;
  uint8_t non_ip = 0;
  uint8_t unparsed = 0;
};

// Register access to one ACL. Offsets are those of kt_acl_regs.h.
class KtAclBus {
 public:
  virtual ~KtAclBus() = default;
  virtual uint32_t read32(uint32_t offset) = 0;
  // May block while the completer holds PREADY low. Returns true on PSLVERR.
  virtual bool write32(uint32_t offset, uint32_t value) = 0;
  // Called just before each COMMIT write with the list and defaults that
  // the commit makes live, for a harness that keeps a reference
  virtual void committing(const std::vector<KtAclRule> &rules, const KtAclDefaults &defaults)
  {
    (void)rules;
    (void)defaults;
  }
};

struct KtAclResult {
  bool ok = false;
  std::string reason;       // why the list was refused, the live program being unchanged
  bool rebuilt = false;     // the change was made by a full rebuild
  bool recovered = false;   // a reset was seen and the program written again in full
  kt_acl::Usage usage;      // of the program committed, or of the attempt refused
  unsigned node_rows = 0;   // node rows written
  unsigned rule_rows = 0;   // rule rows written
};

class KtAclDriver {
 public:
  explicit KtAclDriver(KtAclBus &bus);
  ~KtAclDriver();
  KtAclDriver(const KtAclDriver &) = delete;
  KtAclDriver &operator=(const KtAclDriver &) = delete;

  // A new list by a full rebuild into free space. The driver gives the
  // priorities, rising along the list with gaps; the caller's are ignored.
  KtAclResult load(const std::vector<KtAclRule> &rules, const KtAclDefaults &defaults = {});
  // One rule placed before position (size() appends), by path copy
  KtAclResult insert(size_t position, const KtAclRule &rule);
  KtAclResult erase(size_t position);
  // The live list again, compiled afresh into free space
  KtAclResult rebuild();
  KtAclResult set_defaults(const KtAclDefaults &defaults);
  // Writes the live program in full and commits it if STATUS.PROGRAMMED
  // reads 0. A change seen to follow a reset writes its own program in full,
  // or the live one again if it is refused.
  KtAclResult recover();
  // Polls STATUS up to `polls` times and frees the rows of the retired
  // program once OLD_LIVE reads clear. Returns true when nothing is retiring.
  bool reclaim(unsigned polls = 1);

  // The live list, with the priorities written to the rule rows
  const std::vector<KtAclRule> &rules() const { return rules_; }
  const KtAclDefaults &defaults() const { return defaults_; }
  std::array<uint8_t, kt_acl::kTrees> quota() const;
  // Rows and slots held, by the live program and any that is retiring
  std::array<unsigned, kt_acl::kLevels + 1> rows_held() const;
  unsigned slots_held() const { return slots_.used(); }
  // Order of the largest free block of each level, -1 when the level is full
  std::array<int, kt_acl::kLevels + 1> largest_free() const;
  // Of the live program alone
  kt_acl::Usage usage() const;
  bool retiring() const { return retiring_.has_value(); }

 private:
  struct Row {
    bool leaf = true;
    kt_acl::Cut cut;
    int block = -1;  // child block
    std::vector<int> rules;  // leaf, entry numbers
  };
  struct Block {
    unsigned level = 0;
    unsigned base = 0;
    unsigned width = 0;
    std::vector<Row> rows;
    unsigned refs = 0;
    bool written = false;
  };
  struct Entry {
    KtAclRule rule;
    unsigned tree = 0;
    int slot = -1;
    unsigned leaf_refs = 0;
    unsigned list_refs = 0;
    bool written = false;
    bool in_use = false;
  };
  struct Program {
    std::array<Row, kt_acl::kTrees> roots;
    std::array<uint8_t, kt_acl::kTrees> quota{};
    KtAclDefaults defaults;
    std::vector<int> list;  // entries in list order
  };

  // CHANGES
  KtAclResult load_change(const std::vector<KtAclRule> &rules, const KtAclDefaults &defaults);
  KtAclResult insert_change(size_t position, const KtAclRule &rule);
  KtAclResult erase_change(size_t position);
  KtAclResult rebuild_change();
  KtAclResult set_defaults_change(const KtAclDefaults &defaults);

  // STATUS AND RESET
  bool settle(KtAclResult &result);
  KtAclResult recommit(KtAclResult result);
  KtAclResult settled(KtAclResult result);
  void forget_hardware();
  void forget_staging();

  // PROGRAMS
  KtAclResult full_rebuild(const std::vector<KtAclRule> &rules, const KtAclDefaults &defaults, bool renumber);
  bool update_row(const Row &old_row, const kt_acl::Region &region, unsigned level, const kt_acl::Shape &touched,
                  const std::vector<uint32_t> &order, unsigned quota, Row &out, bool &changed, std::string &reason);
  bool materialize(const kt_acl::Tree &tree, uint32_t node, unsigned level, const std::vector<int> &entry_of,
                   Row &out, std::string &reason);
  bool make_leaf(const std::vector<int> &entries, Row &out, std::string &reason);
  Row copy_row(const Row &row);
  void release_row(const Row &row);
  void hold_list(const std::vector<int> &list);
  void release_program(Program &program);
  KtAclResult commit(Program &staged, KtAclResult result);
  void write_program(const Program &program, KtAclResult &result);
  void write_block(int block, KtAclResult &result);
  void write_rule(int entry, KtAclResult &result);
  void write(uint32_t offset, uint32_t value);
  void write_staged(uint32_t offset, uint32_t value, std::optional<uint32_t> &cache);

  // ENTRIES AND BLOCKS
  int new_entry(const KtAclRule &rule);
  void drop_entry(int entry);
  int new_block(unsigned level, unsigned width, std::string &reason);
  uint64_t row_word(const Row &row) const;
  std::vector<uint32_t> tree_order(const std::vector<int> &list, unsigned tree) const;
  void collect_usage(const Row &row, unsigned level, std::vector<bool> &seen, kt_acl::Usage &usage, unsigned &depth,
                     std::vector<bool> &slots) const;
  void refresh_rules();

  KtAclBus &bus_;
  std::vector<Block> blocks_;
  std::vector<int> free_blocks_;
  std::vector<Entry> entries_;
  std::vector<kt_acl::Shape> shapes_;  // per entry
  std::vector<int> free_entries_;
  std::array<kt_acl::BuddyAllocator, kt_acl::kLevels> levels_;
  kt_acl::SlotAllocator slots_;

  Program live_;
  std::optional<Program> retiring_;
  std::vector<KtAclRule> rules_;
  KtAclDefaults defaults_;
  bool committed_ = false;  // a program of ours has been committed
  bool fresh_ = false;      // a reset was seen and nothing committed since
  uint8_t generation_ = 0;

  // staging registers as last written
  std::optional<uint32_t> node_index_;
  std::optional<uint32_t> node_lo_;
  std::optional<uint32_t> rule_slot_;
  std::array<std::optional<uint32_t>, 14> rule_words_;
};

#endif
