#include <cstdio>
#include <cstdlib>
#include <string>

#include "ka_rulegen.h"
#include "kt_acl_compile.h"

// Compiles 1,024-rule sets of every kind that must fit and reports their use
// of the memories. Fails unless each fits within half of every memory.
int main(int argc, char **argv)
{
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  const uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  const unsigned count = argc > 2 ? unsigned(std::strtoul(argv[2], nullptr, 0)) : 1024;
  const unsigned half = kt_acl::kNodes / 2;

  std::printf("%-19s %5s %5s %5s", "kind", "rules", "depth", "quota");
  for (unsigned level = 1; level <= kt_acl::kLevels; ++level) std::printf("   L%u", level);
  std::printf(" %5s %6s %s\n", "slots", "time", "result");

  unsigned misses = 0;
  for (ka::gen::Kind kind : ka::gen::fit_kinds()) {
    const ka::RuleList rules = ka::gen::generate(kind, count, seed);
    const kt_acl::Compiled compiled = kt_acl::compile(rules);
    const kt_acl::Usage &usage = compiled.usage;
    const unsigned depth = std::max(usage.depth[0], usage.depth[1]);
    bool fits = compiled.fits && depth <= kt_acl::kLevels + 1;
    std::printf("%-19s %5zu  %u/%u   %u/%u", ka::gen::kind_name(kind), rules.size(), usage.depth[0], usage.depth[1],
                compiled.quota[0], compiled.quota[1]);
    for (unsigned level = 1; level <= kt_acl::kLevels; ++level) {
      const bool within = usage.nodes[level] <= half;
      fits = fits && within;
      std::printf(" %4u%s", usage.nodes[level], within ? "" : "!");
    }
    fits = fits && usage.rule_slots <= kt_acl::kSlots / 2;
    std::printf(" %5u %5.2fs %s", usage.rule_slots, compiled.seconds, fits ? "fits" : "MISS");
    if (!fits) std::printf(" (%s)", compiled.reason.c_str());
    std::printf("\n");
    if (!fits) ++misses;
  }
  std::printf("node rows per level of %u, within half is %u or fewer; rule slots of %u, half %u; seed %llu\n",
              kt_acl::kNodes, half, kt_acl::kSlots, kt_acl::kSlots / 2, (unsigned long long)seed);
  if (misses) {
    std::printf("FAIL %u kinds do not fit within half of each memory at depth 8 or less\n", misses);
    return 1;
  }
  std::printf("PASS every kind fits within half of each memory at depth 8 or less\n");
  return 0;
}
