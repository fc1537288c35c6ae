#include "tb_tree.h"

#include <algorithm>

namespace tb {

namespace {

uint32_t junk_bits(std::mt19937_64 &rng) { return uint32_t(rng()) & 0x7FF00000u; }

}  // namespace

uint32_t leaf_word(unsigned cls, unsigned action) { return 1u << 31 | (action & 3) << 4 | (cls & 0xF); }

uint32_t test_word(unsigned fsel, uint16_t threshold) { return (fsel & 0xF) << 16 | threshold; }

uint16_t random_threshold(std::mt19937_64 &rng, unsigned fsel) {
  auto pick = [&](unsigned low, unsigned high) { return uint16_t(low + rng() % (high - low + 1)); };
  if (rng() % 16 == 0) return (rng() & 1) ? 0 : 0xFFFF;
  switch (fsel) {
    case kFeatLength:
    case kFeatLenMean:
      return pick(40, 1600);
    case kFeatIat:
    case kFeatIatMean:
      return pick(0, 4000);
    case kFeatCount:
      return pick(1, 60);
    case kFeatSport:
    case kFeatDport:
      return (rng() & 1) ? pick(0, 1024) : uint16_t(rng());
    case kFeatProtocol:
      return std::array<uint16_t, 5>{1, 6, 7, 17, 18}[rng() % 5];
    case kFeatPort:
      return pick(0, 3);
    case kFeatFlags:
      return pick(0, 0x1FF);
    case 13:
    case 14:
    case 15:
      return pick(0, 1);
    default:
      return uint16_t(rng());
  }
}

Program random_full_tree(std::mt19937_64 &rng) {
  Program program{};
  for (unsigned level = 0; level < kt::kLevels; ++level) {
    for (unsigned position = 0; position < (1u << level); ++position) {
      const unsigned index = heap_index(level, position);
      if (level + 1 == kt::kLevels) {
        // The leaf bit is optional on the last level
        uint32_t word = (rng() & 0xFFFF) | (rng() % 16) << 16 | junk_bits(rng);
        if (rng() & 1) word |= 1u << 31;
        program[index] = word;
      } else {
        const unsigned fsel = unsigned(rng() % 16);
        program[index] = test_word(fsel, random_threshold(rng, fsel)) | junk_bits(rng);
      }
    }
  }
  return program;
}

Program random_shallow_tree(std::mt19937_64 &rng, unsigned depth, double early_leaf) {
  Program program{};
  std::uniform_real_distribution<double> unit(0, 1);
  for (unsigned level = 0; level < kt::kLevels; ++level) {
    for (unsigned position = 0; position < (1u << level); ++position) {
      const unsigned index = heap_index(level, position);
      if (level >= depth || unit(rng) < early_leaf) {
        program[index] = leaf_word(unsigned(rng() % 16), unsigned(rng() % 4)) | (uint32_t(rng()) & 0xFFC0u) |
                         junk_bits(rng) | (rng() % 16) << 16;
      } else {
        const unsigned fsel = unsigned(rng() % 13);
        program[index] = test_word(fsel, random_threshold(rng, fsel));
      }
    }
  }
  return program;
}

Program binning_tree(unsigned fsel, const std::array<uint16_t, 7> &thresholds) {
  std::array<uint16_t, 7> sorted = thresholds;
  std::sort(sorted.begin(), sorted.end());
  Program program{};
  for (unsigned index = 0; index < kt::kNodes; ++index) program[index] = leaf_word(15, 3);

  // In-order placement: node (level, position) splits at the middle of its range
  program[heap_index(0, 0)] = test_word(fsel, sorted[3]);
  program[heap_index(1, 0)] = test_word(fsel, sorted[1]);
  program[heap_index(1, 1)] = test_word(fsel, sorted[5]);
  program[heap_index(2, 0)] = test_word(fsel, sorted[0]);
  program[heap_index(2, 1)] = test_word(fsel, sorted[2]);
  program[heap_index(2, 2)] = test_word(fsel, sorted[4]);
  program[heap_index(2, 3)] = test_word(fsel, sorted[6]);
  for (unsigned position = 0; position < 8; ++position)
    program[heap_index(3, position)] = leaf_word(position, position & 3);
  return program;
}

Program constant_tree(unsigned cls, unsigned action) {
  Program program{};
  for (unsigned index = 0; index < kt::kNodes; ++index) program[index] = leaf_word(cls, action);
  return program;
}

}  // namespace tb
