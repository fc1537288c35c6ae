#pragma once

#include <array>
#include <cstdint>
#include <random>

#include "kt_model.h"

namespace tb {

using Program = std::array<uint32_t, kt::kNodes>;

enum Feature : unsigned {
  kFeatLength = 0,
  kFeatIat = 1,
  kFeatCount = 2,
  kFeatLenMean = 3,
  kFeatLenVar = 4,
  kFeatIatMean = 5,
  kFeatIatVar = 6,
  kFeatEntropy = 7,
  kFeatSport = 8,
  kFeatDport = 9,
  kFeatProtocol = 10,
  kFeatPort = 11,
  kFeatFlags = 12,
};

uint32_t leaf_word(unsigned cls, unsigned action);
uint32_t test_word(unsigned fsel, uint16_t threshold);
inline unsigned heap_index(unsigned level, unsigned position) { return (1u << level) - 1 + position; }

// A threshold that splits typical values of the feature
uint16_t random_threshold(std::mt19937_64 &rng, unsigned fsel);

// Full tree: tests down to level 6, leaves at level 7, reserved bits filled with junk
Program random_full_tree(std::mt19937_64 &rng);

// Leaves from level `depth` on (depth 0: node 0 is a leaf), random early leaves above
Program random_shallow_tree(std::mt19937_64 &rng, unsigned depth, double early_leaf);

// Bins one feature into eight classes with three levels of tests on sorted thresholds
Program binning_tree(unsigned fsel, const std::array<uint16_t, 7> &thresholds);

// Leaf-only program: every packet gets this class and action
Program constant_tree(unsigned cls, unsigned action);

}  // namespace tb
