#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "fake_acl.h"
#include "ka_frames.h"
#include "ka_rulegen.h"
#include "kt_acl_driver.h"
#include "kt_acl_regs.h"

namespace {

long failures;
long checks;
long fit_misses;
bool fit_suite;  // refusals of lists that must fit count as failures

void expect(bool ok, const std::string &what)
{
  ++checks;
  if (!ok) {
    if (failures < 60) std::printf("ERROR %s\n", what.c_str());
    ++failures;
  }
}

// A list or change refused because the compiled program does not fit. It
// fails the fit suite only, which holds the known miss of the fit target.
void expect_fit(bool ok, const std::string &what)
{
  if (fit_suite) {
    expect(ok, what);
  } else if (!ok) {
    ++fit_misses;
    std::printf("  refused, left to the fit suite: %s\n", what.c_str());
  }
}

using Rng = std::mt19937_64;

ka::Key random_key(Rng &rng)
{
  ka::Key key;
  key.kind = ka::FrameKind::ip;
  key.ipv6 = rng() & 1;
  key.port = uint8_t(rng() & 3);
  key.proto = uint8_t(rng() % 4 == 0 ? rng() : (rng() & 1 ? 6 : 17));

  // only TCP and UDP can be present, and an IPv6 extension header left as
  // the protocol means the chain ran past the walk
  const bool extension = key.ipv6 && (key.proto == 0 || key.proto == 43 || key.proto == 44 || key.proto == 60);
  if (key.proto == 6 || key.proto == 17)
    key.l4 = ka::L4State(rng() % 3);
  else
    key.l4 = extension ? ka::L4State::unknown : ka::L4State::absent;
  key.saddr = key.ipv6 ? ka::Address(rng(), rng()) : ka::Address::ipv4(uint32_t(rng()));
  key.daddr = key.ipv6 ? ka::Address(rng(), rng()) : ka::Address::ipv4(uint32_t(rng()));
  if (key.l4 == ka::L4State::present) {
    key.sport = uint16_t(rng());
    key.dport = uint16_t(rng() % 4 == 0 ? rng() % 1024 : rng());
  }
  return key;
}

// Keys at every prefix edge and range end of the list, inside its rules, and at random
std::vector<ka::Key> keys_for(const ka::RuleList &rules, Rng &rng, size_t edge_limit, size_t random_count)
{
  std::vector<ka::Key> keys = ka::frames::edge_keys(rules, rng, edge_limit);
  for (size_t i = 0; i < random_count; ++i) keys.push_back(random_key(rng));
  return keys;
}

// Every key looked up in the rows the fake holds, against the linear search
// of the list the driver reports as live
unsigned check_lookups(const FakeAcl &fake, const KtAclDriver &driver, const std::vector<ka::Key> &keys,
                       const std::string &label)
{
  const ka::RuleList &rules = driver.rules();
  unsigned wrong = 0;
  for (const ka::Key &key : keys) {
    bool error = false;
    const auto hit = fake.lookup(key, error);
    const int first = ka::first_match(rules, key);
    bool ok = !error;
    if (first < 0) {
      ok = ok && !hit;
    } else {
      const ka::Rule &rule = rules[size_t(first)];
      ok = ok && hit && hit->priority == rule.priority && hit->rule_id == rule.rule_id && hit->action == rule.action;
    }
    if (!ok && wrong++ < 3)
      expect(false, label + ": key " + key.text() + " walks to " + (hit ? "rule " + std::to_string(hit->rule_id) : "a miss")
                        + (error ? " with an illegal node" : "") + ", the list's first match is "
                        + (first < 0 ? "none" : "rule " + std::to_string(rules[size_t(first)].rule_id)));
  }
  expect(wrong == 0, label + ": " + std::to_string(wrong) + " of " + std::to_string(keys.size()) + " keys wrong");
  return wrong;
}

void expect_clean(const FakeAcl &fake, const std::string &label)
{
  for (const std::string &text : fake.violations()) expect(false, label + ": " + text);
}

// Rows the allocators hold equal those of the live program once nothing retires
void expect_no_leak(KtAclDriver &driver, const std::string &label)
{
  expect(driver.reclaim(1000), label + ": retired program not reclaimed");
  const kt_acl::Usage usage = driver.usage();
  const auto held = driver.rows_held();
  for (unsigned level = 1; level <= kt_acl::kLevels; ++level)
    expect(held[level] == usage.nodes[level], label + ": level " + std::to_string(level) + " holds "
                                                  + std::to_string(held[level]) + " rows, the program reaches "
                                                  + std::to_string(usage.nodes[level]));
  expect(driver.slots_held() == usage.rule_slots, label + ": " + std::to_string(driver.slots_held())
                                                      + " slots held, the program reaches "
                                                      + std::to_string(usage.rule_slots));
}

std::string usage_text(const kt_acl::Usage &usage)
{
  std::string text = "depth " + std::to_string(usage.depth[0]) + "/" + std::to_string(usage.depth[1]) + ", rows";
  for (unsigned level = 1; level <= kt_acl::kLevels; ++level) text += " " + std::to_string(usage.nodes[level]);
  return text + ", slots " + std::to_string(usage.rule_slots);
}

// COMPILED LISTS OF EVERY KIND AGAINST THE LINEAR SEARCH
void test_kinds(uint64_t seed)
{
  const std::vector<unsigned> counts = fit_suite ? std::vector<unsigned>{40, 200, 1024} : std::vector<unsigned>{40, 200};
  for (unsigned count : counts) {
    for (ka::gen::Kind kind : ka::gen::kinds()) {
      const std::string label = std::string(ka::gen::kind_name(kind)) + " " + std::to_string(count);
      const ka::RuleList rules = ka::gen::generate(kind, count, seed + count);
      FakeAcl fake(seed);
      KtAclDriver driver(fake);
      const KtAclResult result = driver.load(rules, {3, 4, 5});
      const bool must_fit = kind != ka::gen::Kind::random_fields;
      if (!result.ok) {
        if (must_fit)
          expect_fit(false, label + ": not loaded (" + result.reason + ")");
        else
          std::printf("  %-24s not loaded: %s\n", label.c_str(), result.reason.c_str());
        continue;
      }
      Rng rng(seed * 31 + count);
      const std::vector<ka::Key> keys = keys_for(driver.rules(), rng, count * 24, 4000);
      check_lookups(fake, driver, keys, label);
      expect_clean(fake, label);
      std::printf("  %-24s %s, %zu keys\n", label.c_str(), usage_text(result.usage).c_str(), keys.size());
    }
  }
}

// A7: LONG INSERT AND DELETE SEQUENCES, THEN A FULL REBUILD
void test_update_sequence(uint64_t seed)
{
  for (ka::gen::Kind kind : {ka::gen::Kind::acl_like, ka::gen::Kind::firewall_hosts, ka::gen::Kind::ipv6_heavy}) {
    const std::string label = std::string("updates ") + ka::gen::kind_name(kind);
    Rng rng(seed ^ 0xA7);
    const ka::RuleList pool = ka::gen::generate(kind, 400, seed + 7);
    ka::RuleList start(pool.begin(), pool.begin() + 120);
    FakeAcl fake(seed + 1);
    KtAclDriver driver(fake);
    KtAclResult result = driver.load(start);
    expect_fit(result.ok, label + ": first load (" + result.reason + ")");
    if (!result.ok) continue;

    unsigned inserts = 0, erases = 0, rebuilds = 0, refused = 0;
    uint16_t next_id = 1000;
    for (unsigned step = 0; step < 600; ++step) {
      const size_t size = driver.rules().size();
      if (size < 60 || (size < 300 && rng() % 3 != 0)) {
        ka::Rule rule = pool[rng() % pool.size()];
        rule.rule_id = next_id++;
        rule.action = uint8_t(rng());
        result = driver.insert(size_t(rng() % (size + 1)), rule);
        ++inserts;
      } else {
        result = driver.erase(size_t(rng() % size));
        ++erases;
      }
      if (result.rebuilt) ++rebuilds;
      if (!result.ok) {
        ++refused;
        std::printf("  %s: step %u refused: %s\n", label.c_str(), step, result.reason.c_str());
        expect(driver.rules().size() == size, label + ": a refused change altered the live list");
      }
      if (step % 50 == 49) {
        const std::vector<ka::Key> keys = keys_for(driver.rules(), rng, 600, 300);
        check_lookups(fake, driver, keys, label + " step " + std::to_string(step));
      }
    }
    expect_fit(refused == 0, label + ": " + std::to_string(refused) + " updates refused");
    expect_no_leak(driver, label + " before the rebuild");
    const auto before = driver.rows_held();
    const auto largest = driver.largest_free();

    result = driver.rebuild();
    expect_fit(result.ok, label + ": full rebuild after the sequence (" + result.reason + ")");
    std::printf("  %s: %u inserts, %u erases, %u by rebuild; held before the rebuild", label.c_str(), inserts, erases,
                rebuilds);
    for (unsigned level = 1; level <= kt_acl::kLevels; ++level) std::printf(" %u", before[level]);
    std::printf(", largest free block");
    for (unsigned level = 1; level <= kt_acl::kLevels; ++level)
      std::printf(" %u", largest[level] < 0 ? 0u : 1u << largest[level]);
    std::printf("; rebuild %s, %s\n", result.ok ? "fits" : "refused", usage_text(result.usage).c_str());
    const std::vector<ka::Key> keys = keys_for(driver.rules(), rng, 4000, 1000);
    check_lookups(fake, driver, keys, label + " after the rebuild");
    expect_no_leak(driver, label + " after the rebuild");
    expect_clean(fake, label);
  }
}

// COMMIT AND RECLAIM ORDER
void test_reclaim_order(uint64_t seed)
{
  // The fake's check must be able to fail: a write into a live row is caught
  {
    FakeAcl fake(seed);
    KtAclDriver driver(fake);
    KtAclResult result = driver.load(ka::gen::generate(ka::gen::Kind::acl_like, 60, seed));
    expect(result.ok, "reclaim: load for the checker's own test");
    fake.write32(KA_REG_NODE_INDEX, KA_NODE_INDEX_WORD(1, 0));
    fake.write32(KA_REG_NODE_LO, 0);
    fake.write32(KA_REG_NODE_HI, 0x40);
    expect(!fake.violations().empty(), "reclaim: a write to a live row is not reported by the fake");
  }

  // OLD_LIVE held for many reads: the driver polls and never writes early
  for (ka::gen::Kind kind : {ka::gen::Kind::acl_like, ka::gen::Kind::firewall_like}) {
    for (unsigned hold : {0u, 1u, 5u, 40u}) {
      const std::string label =
          std::string("reclaim ") + ka::gen::kind_name(kind) + ", OLD_LIVE up to " + std::to_string(hold) + " reads";
      FakeAcl fake(seed + hold);
      fake.set_old_live_reads(hold);
      KtAclDriver driver(fake);
      Rng rng(seed + hold);
      const ka::RuleList pool = ka::gen::generate(kind, 200, seed + 3);
      KtAclResult result = driver.load(ka::RuleList(pool.begin(), pool.begin() + 60));
      expect_fit(result.ok, label + ": load (" + result.reason + ")");
      if (!result.ok) continue;
      unsigned refused = 0;
      for (unsigned step = 0; step < 150; ++step) {
        const size_t size = driver.rules().size();
        if (step % 3 == 2) {
          result = driver.erase(size_t(rng() % driver.rules().size()));
        } else if (step % 25 == 24) {
          result = driver.set_defaults({uint8_t(step), 1, 2});
        } else {
          ka::Rule rule = pool[rng() % pool.size()];
          rule.rule_id = uint16_t(2000 + step);
          result = driver.insert(size_t(rng() % (driver.rules().size() + 1)), rule);
        }
        if (!result.ok) {
          if (refused++ < 3) expect_fit(false, label + ": step " + std::to_string(step) + " (" + result.reason + ")");
          expect(driver.rules().size() == size, label + ": a refused change altered the live list");
        }
      }
      expect_fit(refused == 0, label + ": " + std::to_string(refused) + " of 150 changes refused");
      expect(fake.miss_action() == driver.defaults().miss, label + ": MISS action not committed");
      check_lookups(fake, driver, keys_for(driver.rules(), rng, 1500, 500), label);
      expect_clean(fake, label);
      expect_no_leak(driver, label);
      if (hold) expect(fake.old_live_seen() > 0, label + ": OLD_LIVE never read set, the case is not covered");
      std::printf("  %s: %u refused, %llu commits, %llu STATUS reads, OLD_LIVE read set %llu times\n", label.c_str(),
                  refused, (unsigned long long)fake.commits(), (unsigned long long)fake.status_reads(),
                  (unsigned long long)fake.old_live_seen());
    }
  }
}

// RECOVERY AFTER A RESET
void test_recovery(uint64_t seed)
{
  Rng rng(seed ^ 0xA5);
  const ka::RuleList pool = ka::gen::generate(ka::gen::Kind::acl_like, 300, seed + 11);
  FakeAcl fake(seed);
  KtAclDriver driver(fake);
  KtAclResult result = driver.load(ka::RuleList(pool.begin(), pool.begin() + 100), {9, 8, 7});
  expect(result.ok, "recovery: load");

  // reset at rest: PROGRAMMED reads 0 and the whole program is written again
  fake.reset();
  result = driver.recover();
  expect(result.ok && result.recovered, "recovery: reset at rest not recovered");
  expect(fake.miss_action() == 9, "recovery: defaults not committed again");
  check_lookups(fake, driver, keys_for(driver.rules(), rng, 1500, 500), "recovery at rest");

  // reset at rest, seen by the next change, whose commit writes everything
  fake.reset();
  ka::Rule first = pool[150];
  first.rule_id = 2999;
  result = driver.insert(0, first);
  expect(result.ok && result.recovered, "recovery: insert after a reset did not recover");
  check_lookups(fake, driver, keys_for(driver.rules(), rng, 1500, 500), "recovery by an insert");

  // reset at rest, then a change that is refused: the live program is committed again
  fake.reset();
  ka::RuleList too_many;
  for (unsigned i = 0; i < kt_acl::kSlots + 10; ++i) {
    ka::Rule rule;
    rule.set_destination_ipv4(0xC0000000u + i * 13, 32);
    rule.rule_id = uint16_t(i + 1);
    too_many.push_back(rule);
  }
  result = driver.load(too_many);
  expect(!result.ok && result.recovered, "recovery: a refused load after a reset did not commit the live program");
  check_lookups(fake, driver, keys_for(driver.rules(), rng, 1500, 500), "recovery by a refused load");

  // reset in the middle of an update, at every stage of the write sequence
  unsigned recovered = 0;
  for (unsigned round = 0; round < 60; ++round) {
    fake.reset_after(unsigned(rng() % 80));
    ka::Rule rule = pool[100 + rng() % 200];
    rule.rule_id = uint16_t(3000 + round);
    result = driver.insert(size_t(rng() % (driver.rules().size() + 1)), rule);
    expect(result.ok, "recovery: insert with a reset in round " + std::to_string(round) + " (" + result.reason + ")");
    if (result.recovered) ++recovered;
    if (round % 10 == 9)
      check_lookups(fake, driver, keys_for(driver.rules(), rng, 600, 200), "recovery round " + std::to_string(round));
    result = driver.recover();
    if (result.recovered) ++recovered;
  }
  check_lookups(fake, driver, keys_for(driver.rules(), rng, 2000, 500), "recovery after the resets");
  expect_clean(fake, "recovery");
  expect(recovered > 20, "recovery: only " + std::to_string(recovered) + " of 60 resets were met, too few to count");
  std::printf("  recovery: %u recoveries in 60 updates with a reset injected\n", recovered);
}

// A LIST THAT DOES NOT FIT LEAVES THE LIVE PROGRAM AS IT WAS
void test_no_fit(uint64_t seed)
{
  Rng rng(seed);
  FakeAcl fake(seed);
  KtAclDriver driver(fake);
  KtAclResult result = driver.load(ka::gen::generate(ka::gen::Kind::nested_prefixes, 150, seed));
  expect(result.ok, "no fit: first load");
  const ka::RuleList live = driver.rules();
  const uint64_t commits = fake.commits();
  const auto held = driver.rows_held();

  // more distinct host rules than rule slots
  ka::RuleList hosts;
  for (unsigned i = 0; i < kt_acl::kSlots + 100; ++i) {
    ka::Rule rule;
    rule.versions = ka::kVersionIpv4;
    rule.set_source_ipv4(0x0A000000u + i * 7, 32);
    rule.rule_id = uint16_t(i + 1);
    hosts.push_back(rule);
  }
  result = driver.load(hosts);
  expect(!result.ok, "no fit: more rules than slots was accepted");
  std::printf("  no fit, %zu host rules: %s\n", hosts.size(), result.reason.c_str());
  expect(result.reason.find("slot") != std::string::npos, "no fit: reason does not name the rule slots");
  expect(fake.commits() == commits, "no fit: a commit was written");
  expect(driver.rules().size() == live.size(), "no fit: the live list changed");
  const auto after = driver.rows_held();
  for (unsigned level = 1; level <= kt_acl::kLevels; ++level)
    expect(after[level] == held[level], "no fit: rows held at level " + std::to_string(level) + " changed");
  check_lookups(fake, driver, keys_for(driver.rules(), rng, 1500, 500), "no fit, live program");
  expect_clean(fake, "no fit");
}

}  // namespace

int main(int argc, char **argv)
{
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  const uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  fit_suite = argc > 2 && std::string(argv[2]) == "fit";
  std::vector<std::pair<const char *, std::function<void(uint64_t)>>> tests = {
      {"kinds", test_kinds},
      {"update_sequence", test_update_sequence},
      {"reclaim_order", test_reclaim_order},
  };
  if (!fit_suite) {
    tests.emplace_back("recovery", test_recovery);
    tests.emplace_back("no_fit", test_no_fit);
  }
  const char *only = argc > 3 ? argv[3] : nullptr;
  for (const auto &test : tests) {
    if (only && std::string(only) != test.first) continue;
    const long before = failures;
    std::printf("%s\n", test.first);
    try {
      test.second(seed);
    } catch (const std::exception &error) {
      expect(false, std::string(test.first) + ": exception: " + error.what());
    }
    std::printf("%s %s\n", failures == before ? "PASS" : "FAIL", test.first);
  }
  if (fit_misses) std::printf("%ld refusals of lists that must fit, left to the fit suite\n", fit_misses);
  std::printf("%s suite: %ld checks, %ld failed, seed %llu\n", fit_suite ? "fit" : "driver", checks, failures,
              (unsigned long long)seed);
  return failures ? 1 : 0;
}
