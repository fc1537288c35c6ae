#include "kt_acl_alloc.h"

#include <stdexcept>

namespace kt_acl {

BuddyAllocator::BuddyAllocator(unsigned size_order) : size_order_(size_order), free_(size_order + 1)
{
  free_[size_order].insert(0);
}

bool BuddyAllocator::allocate(unsigned order, unsigned &base)
{
  if (order > size_order_) return false;
  unsigned found = order;
  while (found <= size_order_ && free_[found].empty()) ++found;
  if (found > size_order_) return false;

  // lowest free block of the nearest order, split down to the size asked
  base = *free_[found].begin();
  free_[found].erase(free_[found].begin());
  while (found > order) {
    --found;
    free_[found].insert(base + (1u << found));
  }
  used_ += 1u << order;
  return true;
}

void BuddyAllocator::release(unsigned base, unsigned order)
{
  if (order > size_order_ || (base & ((1u << order) - 1u)) || base >= size())
    throw std::logic_error("release of a block that is not aligned");
  used_ -= 1u << order;
  while (order < size_order_) {
    const unsigned buddy = base ^ (1u << order);
    auto it = free_[order].find(buddy);
    if (it == free_[order].end()) break;
    free_[order].erase(it);
    base &= ~(1u << order);
    ++order;
  }
  if (!free_[order].insert(base).second) throw std::logic_error("block released twice");
}

int BuddyAllocator::largest_free() const
{
  for (int order = int(size_order_); order >= 0; --order)
    if (!free_[unsigned(order)].empty()) return order;
  return -1;
}

SlotAllocator::SlotAllocator(unsigned size) : size_(size)
{
  for (unsigned slot = 0; slot < size; ++slot) free_.insert(free_.end(), slot);
}

bool SlotAllocator::allocate(unsigned &slot)
{
  if (free_.empty()) return false;
  slot = *free_.begin();
  free_.erase(free_.begin());
  return true;
}

void SlotAllocator::release(unsigned slot)
{
  if (slot >= size_ || !free_.insert(slot).second) throw std::logic_error("slot released twice");
}

}  // namespace kt_acl
