#ifndef KT_ACL_ALLOC_H
#define KT_ACL_ALLOC_H

#include <cstdint>
#include <set>
#include <vector>

namespace kt_acl {

// Buddy allocator of one level memory. A block of 2^order rows starts at a
// multiple of its size, as a child block must.
class BuddyAllocator {
 public:
  explicit BuddyAllocator(unsigned size_order = 11);

  bool allocate(unsigned order, unsigned &base);
  void release(unsigned base, unsigned order);
  unsigned used() const { return used_; }
  unsigned size() const { return 1u << size_order_; }
  // Order of the largest free block, or -1 when full
  int largest_free() const;

 private:
  unsigned size_order_;
  unsigned used_ = 0;
  std::vector<std::set<unsigned>> free_;  // bases per order
};

// Rule slots, any slot fits any rule
class SlotAllocator {
 public:
  explicit SlotAllocator(unsigned size);

  bool allocate(unsigned &slot);
  void release(unsigned slot);
  unsigned used() const { return size_ - unsigned(free_.size()); }

 private:
  unsigned size_;
  std::set<unsigned> free_;
};

}  // namespace kt_acl

#endif
