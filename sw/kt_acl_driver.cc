#include "kt_acl_driver.h"

#include <algorithm>
#include <stdexcept>

#include "kt_acl_regs.h"

using kt_acl::kLevels;
using kt_acl::kTrees;

namespace {

constexpr int kPriorityGap = 64;
constexpr int kPriorityEnd = 0x10000;
constexpr unsigned kRetirePolls = 100000;  // STATUS reads before a stuck OLD_LIVE is reported
constexpr unsigned kCommitAttempts = 4;

std::array<uint32_t, KA_RULE_WORDS> rule_row(const KtAclRule &rule)
{
  std::array<uint32_t, KA_RULE_WORDS> words{};
  auto put128 = [&](uint32_t lsb, const KtAclAddr &address) {
    ka_row_put(words.data(), lsb, 32, uint32_t(address.low));
    ka_row_put(words.data(), lsb + 32, 32, uint32_t(address.low >> 32));
    ka_row_put(words.data(), lsb + 64, 32, uint32_t(address.high));
    ka_row_put(words.data(), lsb + 96, 32, uint32_t(address.high >> 32));
  };
  put128(KA_RULE_SADDR_LSB, rule.source);
  put128(KA_RULE_DADDR_LSB, rule.destination);
  ka_row_put(words.data(), KA_RULE_SLEN_LSB, 8, std::min<uint32_t>(rule.source_length, KA_PREFIX_LEN_MAX));
  ka_row_put(words.data(), KA_RULE_DLEN_LSB, 8, std::min<uint32_t>(rule.destination_length, KA_PREFIX_LEN_MAX));
  ka_row_put(words.data(), KA_RULE_SPORT_LO_LSB, 16, rule.source_port_low);
  ka_row_put(words.data(), KA_RULE_SPORT_HI_LSB, 16, rule.source_port_high);
  ka_row_put(words.data(), KA_RULE_DPORT_LO_LSB, 16, rule.destination_port_low);
  ka_row_put(words.data(), KA_RULE_DPORT_HI_LSB, 16, rule.destination_port_high);
  ka_row_put(words.data(), KA_RULE_PROTO_LSB, 8, rule.protocol);
  ka_row_put(words.data(), KA_RULE_PROTO_ANY_LSB, 1, rule.any_protocol ? 1 : 0);
  ka_row_put(words.data(), KA_RULE_PORT_MASK_LSB, 4, rule.port_mask);
  ka_row_put(words.data(), KA_RULE_L4_STATES_LSB, 3, rule.l4_states);
  ka_row_put(words.data(), KA_RULE_VERSIONS_LSB, 2, rule.versions);
  ka_row_put(words.data(), KA_RULE_PRIORITY_LSB, 16, rule.priority);
  ka_row_put(words.data(), KA_RULE_RULE_ID_LSB, 16, rule.rule_id);
  ka_row_put(words.data(), KA_RULE_ACTION_LSB, 8, rule.action);
  return words;
}

bool same_rule(const KtAclRule &a, const KtAclRule &b)
{
  return rule_row(a) == rule_row(b);
}

}  // namespace

KtAclDriver::KtAclDriver(KtAclBus &bus) : bus_(bus), slots_(kt_acl::kSlots)
{
  live_.roots[0].leaf = live_.roots[1].leaf = true;
}

KtAclDriver::~KtAclDriver() = default;

// STATUS AND RESET
// Frees the retired program once OLD_LIVE reads clear, and writes the live
// program again when the block has been reset since our last commit.
bool KtAclDriver::settle(KtAclResult &result)
{
  uint32_t status = bus_.read32(KA_REG_STATUS);
  const uint8_t generation = uint8_t(KA_FIELD_GET(status, KA_STATUS_GENERATION));
  const bool lost = committed_ && (!(status & KA_STATUS_PROGRAMMED) || generation != generation_);
  if (lost) {
    // the change's own commit writes the whole program
    forget_hardware();
    result.recovered = true;
  }

  unsigned polls = 0;
  while (retiring_ && (status & KA_STATUS_OLD_LIVE)) {
    if (++polls > kRetirePolls) {
      result.reason = "STATUS.OLD_LIVE stays set, so the retired program's rows cannot be reused";
      return false;
    }
    status = bus_.read32(KA_REG_STATUS);
  }
  if (retiring_) {
    release_program(*retiring_);
    retiring_.reset();
  }
  return true;
}

// After a reset nothing of ours is in the memories and no old lookup is in
// flight, so every row is written again and the retired rows are free.
void KtAclDriver::forget_hardware()
{
  fresh_ = true;
  for (Block &block : blocks_) block.written = false;
  for (Entry &entry : entries_) entry.written = false;
  forget_staging();
  if (retiring_) {
    release_program(*retiring_);
    retiring_.reset();
  }
}

void KtAclDriver::forget_staging()
{
  node_index_.reset();
  node_lo_.reset();
  rule_slot_.reset();
  for (auto &word : rule_words_) word.reset();
}

KtAclResult KtAclDriver::recover()
{
  KtAclResult result;
  result.ok = settle(result);
  if (result.ok && fresh_ && committed_) return recommit(result);
  result.usage = usage();
  return result;
}

// The live program committed again in full, after a reset
KtAclResult KtAclDriver::recommit(KtAclResult result)
{
  Program again = live_;
  for (Row &root : again.roots) root = copy_row(root);
  hold_list(again.list);
  result = commit(again, result);
  // the program retired by this commit holds the same rows as the live one
  if (retiring_) {
    release_program(*retiring_);
    retiring_.reset();
  }
  return result;
}

// A refused change after a reset still leaves the live program committed
KtAclResult KtAclDriver::settled(KtAclResult result)
{
  if (result.ok || !fresh_ || !committed_) return result;
  const KtAclResult again = recommit(KtAclResult{});
  result.recovered = true;
  result.node_rows += again.node_rows;
  result.rule_rows += again.rule_rows;
  return result;
}

bool KtAclDriver::reclaim(unsigned polls)
{
  for (unsigned poll = 0; poll < polls && retiring_; ++poll) {
    if (bus_.read32(KA_REG_STATUS) & KA_STATUS_OLD_LIVE) continue;
    release_program(*retiring_);
    retiring_.reset();
  }
  return !retiring_;
}

// PUBLIC CHANGES
KtAclResult KtAclDriver::load(const std::vector<KtAclRule> &rules, const KtAclDefaults &defaults)
{
  return settled(load_change(rules, defaults));
}

KtAclResult KtAclDriver::load_change(const std::vector<KtAclRule> &rules, const KtAclDefaults &defaults)
{
  KtAclResult result;
  if (!settle(result)) return result;
  return full_rebuild(rules, defaults, true);
}

KtAclResult KtAclDriver::rebuild()
{
  return settled(rebuild_change());
}

KtAclResult KtAclDriver::rebuild_change()
{
  KtAclResult result;
  if (!settle(result)) return result;
  return full_rebuild(rules_, defaults_, false);
}

KtAclResult KtAclDriver::set_defaults(const KtAclDefaults &defaults)
{
  return settled(set_defaults_change(defaults));
}

KtAclResult KtAclDriver::set_defaults_change(const KtAclDefaults &defaults)
{
  KtAclResult result;
  if (!settle(result)) return result;
  Program staged = live_;
  for (Row &root : staged.roots) root = copy_row(root);
  hold_list(staged.list);
  staged.defaults = defaults;
  return commit(staged, result);
}

KtAclResult KtAclDriver::insert(size_t position, const KtAclRule &rule)
{
  return settled(insert_change(position, rule));
}

KtAclResult KtAclDriver::insert_change(size_t position, const KtAclRule &rule)
{
  KtAclResult result;
  if (!settle(result)) return result;
  if (position > rules_.size()) {
    result.reason = "insert past the end of the list";
    return result;
  }

  // a priority between the neighbours, else the whole list is renumbered
  const int previous = position ? int(rules_[position - 1].priority) : -1;
  const int next = position < rules_.size() ? int(rules_[position].priority) : kPriorityEnd;
  std::vector<KtAclRule> list = rules_;
  list.insert(list.begin() + long(position), rule);
  const bool one_tree = live_.quota[0] + live_.quota[1] == 0;
  if (next - previous < 2 || one_tree) {
    result = full_rebuild(list, defaults_, true);
    result.rebuilt = true;
    return result;
  }
  list[position].priority =
      uint16_t(position < rules_.size() ? (previous + next) / 2
                                        : std::min(previous + kPriorityGap, (previous + kPriorityEnd) / 2));

  const int entry = new_entry(list[position]);
  unsigned tree = kt_acl::preferred_tree(rule);
  if (live_.quota[tree] == 0) tree ^= 1;
  entries_[entry].tree = tree;

  Program staged;
  staged.quota = live_.quota;
  staged.defaults = defaults_;
  staged.list = live_.list;
  staged.list.insert(staged.list.begin() + long(position), entry);
  hold_list(staged.list);
  staged.roots[tree ^ 1] = copy_row(live_.roots[tree ^ 1]);

  bool changed = false;
  Row root;
  const std::vector<uint32_t> order = tree_order(staged.list, tree);
  if (!update_row(live_.roots[tree], kt_acl::Region(), 0, shapes_[entry], order, staged.quota[tree], root, changed,
                  result.reason)) {
    release_program(staged);
    result = full_rebuild(list, defaults_, false);
    result.rebuilt = true;
    return result;
  }
  staged.roots[tree] = changed ? root : copy_row(live_.roots[tree]);
  return commit(staged, result);
}

KtAclResult KtAclDriver::erase(size_t position)
{
  return settled(erase_change(position));
}

KtAclResult KtAclDriver::erase_change(size_t position)
{
  KtAclResult result;
  if (!settle(result)) return result;
  if (position >= rules_.size()) {
    result.reason = "erase past the end of the list";
    return result;
  }
  const int entry = live_.list[position];
  const unsigned tree = entries_[entry].tree;

  Program staged;
  staged.quota = live_.quota;
  staged.defaults = defaults_;
  staged.list = live_.list;
  staged.list.erase(staged.list.begin() + long(position));
  hold_list(staged.list);
  staged.roots[tree ^ 1] = copy_row(live_.roots[tree ^ 1]);

  bool changed = false;
  Row root;
  const std::vector<uint32_t> order = tree_order(staged.list, tree);
  if (!update_row(live_.roots[tree], kt_acl::Region(), 0, shapes_[entry], order, staged.quota[tree], root, changed,
                  result.reason)) {
    release_program(staged);
    std::vector<KtAclRule> list = rules_;
    list.erase(list.begin() + long(position));
    result = full_rebuild(list, defaults_, false);
    result.rebuilt = true;
    return result;
  }
  staged.roots[tree] = changed ? root : copy_row(live_.roots[tree]);
  return commit(staged, result);
}

// FULL REBUILD
KtAclResult KtAclDriver::full_rebuild(const std::vector<KtAclRule> &rules, const KtAclDefaults &defaults,
                                      bool renumber)
{
  KtAclResult result;
  std::vector<KtAclRule> list = rules;
  if (renumber) {
    const int gap = std::max(1, std::min<int>(kPriorityGap, (kPriorityEnd - 1) / int(list.size() + 1)));
    for (size_t i = 0; i < list.size(); ++i) list[i].priority = uint16_t(gap * int(i + 1));
  } else {
    for (size_t i = 1; i < list.size(); ++i) {
      if (list[i].priority <= list[i - 1].priority) {
        result.reason = "priorities do not rise along the list";
        return result;
      }
    }
  }

  kt_acl::CompileOptions options;
  options.level_limit = kt_acl::kNodes;
  options.slot_limit = kt_acl::kSlots;
  const kt_acl::Compiled compiled = kt_acl::compile(list, options);
  result.usage = compiled.usage;
  if (!compiled.fits) {
    result.reason = compiled.reason;
    return result;
  }

  // Entries of the live list are kept where the rule is unchanged, so their
  // slots are shared with the live program and not written again
  Program staged;
  staged.quota = compiled.quota;
  staged.defaults = defaults;
  std::vector<int> entry_of(list.size());
  std::vector<bool> reused(live_.list.size(), false);
  std::vector<std::pair<int, unsigned>> previous_trees;
  size_t cursor = 0;
  for (size_t i = 0; i < list.size(); ++i) {
    int entry = -1;
    for (size_t k = cursor; k < live_.list.size(); ++k) {
      const int candidate = live_.list[k];
      if (!reused[k] && same_rule(entries_[candidate].rule, list[i])) {
        entry = candidate;
        reused[k] = true;
        cursor = k + 1;
        break;
      }
    }
    if (entry < 0) entry = new_entry(list[i]);
    previous_trees.emplace_back(entry, entries_[entry].tree);
    entries_[entry].tree = compiled.tree_of[i];
    entry_of[i] = entry;
    staged.list.push_back(entry);
  }
  hold_list(staged.list);

  for (unsigned t = 0; t < kTrees; ++t) {
    const kt_acl::Tree &tree = compiled.trees[t];
    if (tree.nodes.empty()) continue;
    if (!materialize(tree, tree.root, 0, entry_of, staged.roots[t], result.reason)) {
      for (auto it = previous_trees.rbegin(); it != previous_trees.rend(); ++it) entries_[it->first].tree = it->second;
      release_program(staged);
      return result;
    }
  }
  result = commit(staged, result);
  result.rebuilt = true;
  return result;
}

// PATH COPY
// Returns in `out` the row that replaces old_row for the new order, with
// `changed` clear when the old row still serves. Only rows whose region meets
// the rule inserted or erased can change.
bool KtAclDriver::update_row(const Row &old_row, const kt_acl::Region &region, unsigned level,
                             const kt_acl::Shape &touched, const std::vector<uint32_t> &order, unsigned quota,
                             Row &out, bool &changed, std::string &reason)
{
  changed = false;
  if (!kt_acl::intersects(touched, region)) return true;

  if (old_row.leaf) {
    const std::vector<uint32_t> found = kt_acl::candidates(shapes_, order, region);
    const std::vector<int> entries(found.begin(), found.end());
    if (entries == old_row.rules) return true;
    if (entries.size() <= quota) {
      changed = true;
      return make_leaf(entries, out, reason);
    }
    kt_acl::Tree subtree;
    uint32_t node = 0;
    kt_acl::BuildOptions options;
    options.quota = quota;
    if (!kt_acl::build_subtree(shapes_, found, region, level, options, subtree, node, reason)) return false;
    std::vector<int> identity(shapes_.size());
    for (size_t i = 0; i < identity.size(); ++i) identity[i] = int(i);
    changed = true;
    return materialize(subtree, node, level, identity, out, reason);
  }

  const unsigned child_level = blocks_[old_row.block].level;
  const unsigned children = 1u << old_row.cut.width;
  std::vector<Row> rows(children);
  std::vector<bool> fresh(children, false);
  bool any = false;
  for (unsigned j = 0; j < children; ++j) {
    const kt_acl::Region child = kt_acl::child_region(region, old_row.cut, j);
    bool child_changed = false;
    const Row old_child = blocks_[old_row.block].rows[j];
    if (!update_row(old_child, child, level + 1, touched, order, quota, rows[j], child_changed, reason)) {
      for (unsigned k = 0; k < j; ++k)
        if (fresh[k]) release_row(rows[k]);
      return false;
    }
    fresh[j] = child_changed;
    any = any || child_changed;
  }
  if (!any) return true;

  const int block = new_block(child_level, old_row.cut.width, reason);
  if (block < 0) {
    for (unsigned j = 0; j < children; ++j)
      if (fresh[j]) release_row(rows[j]);
    return false;
  }
  for (unsigned j = 0; j < children; ++j)
    blocks_[block].rows[j] = fresh[j] ? rows[j] : copy_row(blocks_[old_row.block].rows[j]);
  out = Row{};
  out.leaf = false;
  out.cut = old_row.cut;
  out.block = block;
  blocks_[block].refs++;
  changed = true;
  return true;
}

bool KtAclDriver::materialize(const kt_acl::Tree &tree, uint32_t node, unsigned level,
                              const std::vector<int> &entry_of, Row &out, std::string &reason)
{
  const kt_acl::TreeNode &source = tree.nodes[node];
  if (source.leaf) {
    std::vector<int> entries;
    for (uint32_t rule : source.rules) entries.push_back(entry_of[rule]);
    return make_leaf(entries, out, reason);
  }
  const int block = new_block(level + 1, source.cut.width, reason);
  if (block < 0) return false;
  for (size_t j = 0; j < source.children.size(); ++j) {
    Row child;
    if (!materialize(tree, source.children[j], level + 1, entry_of, child, reason)) {
      for (size_t k = 0; k < j; ++k) release_row(blocks_[block].rows[k]);
      blocks_[block].rows.assign(blocks_[block].rows.size(), Row{});
      blocks_[block].refs = 1;
      Row owner;
      owner.leaf = false;
      owner.block = block;
      release_row(owner);  // frees the block itself, its rows being empty leaves now
      return false;
    }
    blocks_[block].rows[j] = child;
  }
  out = Row{};
  out.leaf = false;
  out.cut = source.cut;
  out.block = block;
  blocks_[block].refs++;
  return true;
}

bool KtAclDriver::make_leaf(const std::vector<int> &entries, Row &out, std::string &reason)
{
  for (size_t i = 0; i < entries.size(); ++i) {
    Entry &entry = entries_[entries[i]];
    if (entry.slot < 0) {
      unsigned slot = 0;
      if (!slots_.allocate(slot)) {
        for (size_t k = 0; k < i; ++k) {
          Row partial;
          partial.rules = {entries[k]};
          release_row(partial);
        }
        reason = "rule slots: all " + std::to_string(kt_acl::kSlots) + " in use";
        return false;
      }
      entry.slot = int(slot);
      entry.written = false;
    }
    entry.leaf_refs++;
  }
  out = Row{};
  out.leaf = true;
  out.rules = entries;
  return true;
}

// REFERENCES
KtAclDriver::Row KtAclDriver::copy_row(const Row &row)
{
  if (row.leaf) {
    for (int entry : row.rules) entries_[entry].leaf_refs++;
  } else {
    blocks_[row.block].refs++;
  }
  return row;
}

void KtAclDriver::release_row(const Row &row)
{
  if (row.leaf) {
    for (int number : row.rules) {
      Entry &entry = entries_[number];
      if (--entry.leaf_refs == 0 && entry.slot >= 0) {
        slots_.release(unsigned(entry.slot));
        entry.slot = -1;
        entry.written = false;
      }
      drop_entry(number);
    }
    return;
  }
  Block &block = blocks_[row.block];
  if (--block.refs) return;
  const std::vector<Row> rows = std::move(block.rows);
  levels_[block.level - 1].release(block.base, block.width);
  block.rows.clear();
  free_blocks_.push_back(row.block);
  for (const Row &child : rows) release_row(child);
}

void KtAclDriver::hold_list(const std::vector<int> &list)
{
  for (int entry : list) entries_[entry].list_refs++;
}

void KtAclDriver::release_program(Program &program)
{
  for (Row &root : program.roots) {
    release_row(root);
    root = Row{};
  }
  for (int entry : program.list) {
    entries_[entry].list_refs--;
    drop_entry(entry);
  }
  program.list.clear();
}

int KtAclDriver::new_entry(const KtAclRule &rule)
{
  int number;
  if (free_entries_.empty()) {
    number = int(entries_.size());
    entries_.emplace_back();
    shapes_.emplace_back();
  } else {
    number = free_entries_.back();
    free_entries_.pop_back();
  }
  entries_[number] = Entry{};
  entries_[number].rule = rule;
  entries_[number].in_use = true;
  shapes_[number] = kt_acl::shape_of(rule);
  return number;
}

void KtAclDriver::drop_entry(int number)
{
  Entry &entry = entries_[number];
  if (!entry.in_use || entry.leaf_refs || entry.list_refs) return;
  entry.in_use = false;
  shapes_[number] = kt_acl::Shape{};
  shapes_[number].empty = true;
  free_entries_.push_back(number);
}

int KtAclDriver::new_block(unsigned level, unsigned width, std::string &reason)
{
  unsigned base = 0;
  if (level < 1 || level > kLevels) {
    reason = "depth: a child block below level 7";
    return -1;
  }
  if (!levels_[level - 1].allocate(width, base)) {
    reason = "level " + std::to_string(level) + " nodes: no free block of " + std::to_string(1u << width) + " rows, "
             + std::to_string(levels_[level - 1].used()) + " of " + std::to_string(kt_acl::kNodes) + " in use";
    return -1;
  }
  int number;
  if (free_blocks_.empty()) {
    number = int(blocks_.size());
    blocks_.emplace_back();
  } else {
    number = free_blocks_.back();
    free_blocks_.pop_back();
  }
  Block &block = blocks_[number];
  block = Block{};
  block.level = level;
  block.base = base;
  block.width = width;
  block.rows.assign(1u << width, Row{});
  return number;
}

// COMMIT
// Rows first, then the shadows, then COMMIT. The live program becomes the
// retiring one, whose rows are freed by a later settle or reclaim.
KtAclResult KtAclDriver::commit(Program &staged, KtAclResult result)
{
  // QUOTA is written ahead of the rows and read back around COMMIT. A reset
  // returns it to 0, so one that came while the program was written is seen
  // and the whole program is written again.
  const uint32_t quota = KA_QUOTA_WORD(staged.quota[0], staged.quota[1]);
  bool done = false;
  for (unsigned attempt = 0; attempt < kCommitAttempts && !done; ++attempt) {
    write(KA_REG_QUOTA, quota);
    const uint32_t start = bus_.read32(KA_REG_STATUS);
    const bool reset_seen = !(start & KA_STATUS_PROGRAMMED)
                            || uint8_t(KA_FIELD_GET(start, KA_STATUS_GENERATION)) != generation_;
    if (committed_ && !fresh_ && reset_seen) {
      forget_hardware();
      result.recovered = true;
      continue;
    }
    write_program(staged, result);
    const uint32_t before = bus_.read32(KA_REG_STATUS);
    if (bus_.read32(KA_REG_QUOTA) == quota) {
      std::vector<KtAclRule> list;
      for (int entry : staged.list) list.push_back(entries_[entry].rule);
      bus_.committing(list, staged.defaults);
      if (bus_.write32(KA_REG_COMMIT, KA_COMMIT_GO)) throw std::runtime_error("COMMIT refused");
      const uint32_t after = bus_.read32(KA_REG_STATUS);
      const uint8_t expected = uint8_t(KA_FIELD_GET(before, KA_STATUS_GENERATION) + 1);
      generation_ = uint8_t(KA_FIELD_GET(after, KA_STATUS_GENERATION));
      done = (after & KA_STATUS_PROGRAMMED) && generation_ == expected && bus_.read32(KA_REG_QUOTA) == quota;
    }
    if (!done) {
      forget_hardware();
      result.recovered = true;
    }
  }
  if (!done) throw std::runtime_error("resets kept interrupting the commit");

  if (retiring_) {
    release_program(*retiring_);
    retiring_.reset();
  }
  retiring_ = std::move(live_);
  live_ = std::move(staged);
  committed_ = true;
  fresh_ = false;
  defaults_ = live_.defaults;
  refresh_rules();
  result.ok = true;
  result.reason.clear();
  result.usage = usage();
  return result;
}

void KtAclDriver::write_program(const Program &program, KtAclResult &result)
{
  for (const Row &root : program.roots) {
    if (root.leaf) {
      for (int entry : root.rules) write_rule(entry, result);
    } else {
      write_block(root.block, result);
    }
  }
  write(KA_REG_MISS_ACTION, program.defaults.miss);
  write(KA_REG_NON_IP_ACTION, program.defaults.non_ip);
  write(KA_REG_UNPARSED_ACTION, program.defaults.unparsed);
  for (unsigned t = 0; t < kTrees; ++t) {
    const uint64_t word = row_word(program.roots[t]);
    write(KA_REG_ROOT_LO(t), KA_NODE_LO(word));
    if (bus_.write32(KA_REG_ROOT_HI(t), KA_NODE_HI(word))) {
      // a reset cleared the staged low word: stage it again
      write(KA_REG_ROOT_LO(t), KA_NODE_LO(word));
      write(KA_REG_ROOT_HI(t), KA_NODE_HI(word));
    }
  }
}

void KtAclDriver::write_block(int number, KtAclResult &result)
{
  Block &block = blocks_[number];
  if (block.written) return;
  for (const Row &row : block.rows) {
    if (row.leaf) {
      for (int entry : row.rules) write_rule(entry, result);
    } else {
      write_block(row.block, result);
    }
  }
  for (unsigned index = 0; index < block.rows.size(); ++index) {
    const uint64_t word = row_word(block.rows[index]);
    write_staged(KA_REG_NODE_INDEX, KA_NODE_INDEX_WORD(block.level, block.base + index), node_index_);
    write_staged(KA_REG_NODE_LO, KA_NODE_LO(word), node_lo_);
    if (bus_.write32(KA_REG_NODE_HI, KA_NODE_HI(word))) {
      // a reset cleared the staging registers: stage the whole row again
      forget_staging();
      write_staged(KA_REG_NODE_INDEX, KA_NODE_INDEX_WORD(block.level, block.base + index), node_index_);
      write_staged(KA_REG_NODE_LO, KA_NODE_LO(word), node_lo_);
      write(KA_REG_NODE_HI, KA_NODE_HI(word));
    }
    result.node_rows++;
  }
  block.written = true;
}

void KtAclDriver::write_rule(int number, KtAclResult &result)
{
  Entry &entry = entries_[number];
  if (entry.written) return;
  const auto words = rule_row(entry.rule);
  write_staged(KA_REG_RULE_SLOT, uint32_t(entry.slot), rule_slot_);
  for (unsigned w = 0; w + 1 < KA_RULE_WORDS; ++w) write_staged(KA_REG_RULE_WORD(w), words[w], rule_words_[w]);
  if (bus_.write32(KA_REG_RULE_WORD(KA_RULE_WORDS - 1), words[KA_RULE_WORDS - 1])) {
    forget_staging();
    write_staged(KA_REG_RULE_SLOT, uint32_t(entry.slot), rule_slot_);
    for (unsigned w = 0; w + 1 < KA_RULE_WORDS; ++w) write_staged(KA_REG_RULE_WORD(w), words[w], rule_words_[w]);
    write(KA_REG_RULE_WORD(KA_RULE_WORDS - 1), words[KA_RULE_WORDS - 1]);
  }
  entry.written = true;
  result.rule_rows++;
}

void KtAclDriver::write(uint32_t offset, uint32_t value)
{
  if (bus_.write32(offset, value)) throw std::runtime_error("register write refused at offset " + std::to_string(offset));
}

// Staging registers keep their value, so a word already there is not sent again
void KtAclDriver::write_staged(uint32_t offset, uint32_t value, std::optional<uint32_t> &cache)
{
  if (cache && *cache == value) return;
  write(offset, value);
  cache = value;
}

// ROWS
uint64_t KtAclDriver::row_word(const Row &row) const
{
  if (row.leaf) {
    std::array<uint32_t, kt_acl::kLeafSlots> slots{};
    for (size_t i = 0; i < row.rules.size(); ++i) slots[i] = uint32_t(entries_[row.rules[i]].slot);
    return ka_node_leaf(uint32_t(row.rules.size()), slots[0], slots[1], slots[2]);
  }
  const Block &block = blocks_[row.block];
  return ka_node_inner(row.cut.chunk, row.cut.shift, row.cut.width, block.base);
}

std::vector<uint32_t> KtAclDriver::tree_order(const std::vector<int> &list, unsigned tree) const
{
  std::vector<uint32_t> order;
  for (int entry : list)
    if (entries_[entry].tree == tree) order.push_back(uint32_t(entry));
  return order;
}

void KtAclDriver::refresh_rules()
{
  rules_.clear();
  for (int entry : live_.list) rules_.push_back(entries_[entry].rule);
}

// USAGE
std::array<uint8_t, kTrees> KtAclDriver::quota() const { return live_.quota; }

std::array<unsigned, kLevels + 1> KtAclDriver::rows_held() const
{
  std::array<unsigned, kLevels + 1> rows{};
  for (unsigned level = 1; level <= kLevels; ++level) rows[level] = levels_[level - 1].used();
  return rows;
}

std::array<int, kLevels + 1> KtAclDriver::largest_free() const
{
  std::array<int, kLevels + 1> orders{};
  for (unsigned level = 1; level <= kLevels; ++level) orders[level] = levels_[level - 1].largest_free();
  return orders;
}

kt_acl::Usage KtAclDriver::usage() const
{
  kt_acl::Usage usage;
  std::vector<bool> seen(blocks_.size(), false);
  std::vector<bool> slots(kt_acl::kSlots, false);
  for (unsigned t = 0; t < kTrees; ++t) {
    unsigned depth = 0;
    collect_usage(live_.roots[t], 0, seen, usage, depth, slots);
    usage.depth[t] = depth;
  }
  usage.rule_slots = unsigned(std::count(slots.begin(), slots.end(), true));
  return usage;
}

void KtAclDriver::collect_usage(const Row &row, unsigned level, std::vector<bool> &seen, kt_acl::Usage &usage,
                                unsigned &depth, std::vector<bool> &slots) const
{
  depth = std::max(depth, level + 1);
  if (row.leaf) {
    for (int entry : row.rules) slots[unsigned(entries_[entry].slot)] = true;
    return;
  }
  const Block &block = blocks_[row.block];
  if (!seen[row.block]) usage.nodes[level + 1] += unsigned(block.rows.size());
  seen[row.block] = true;
  for (const Row &child : block.rows) collect_usage(child, level + 1, seen, usage, depth, slots);
}
