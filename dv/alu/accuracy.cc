#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "alu_model.h"

namespace {

constexpr int kShortFlow = 4096;
constexpr int kLongFlow = 65536;
constexpr double kRelBound = 0.005;
constexpr double kAbsBound = 1.0 / (1 << 17);

struct Worst {
  double err = 0;  // error over the allowed error, 1.0 is the limit
  double rel = 0;
  int packet = -1;
  double got = 0;
  double want = 0;
};

void note(Worst &worst, double got, double want, int packet) {
  double diff = std::fabs(got - want);
  double allowed = std::max(kRelBound * std::fabs(want), kAbsBound);
  double err = diff / allowed;
  if (err > worst.err) {
    worst.err = err;
    worst.rel = want != 0 ? diff / std::fabs(want) : diff;
    worst.packet = packet;
    worst.got = got;
    worst.want = want;
  }
}

struct Result {
  Worst len_mean, len_var, iat_mean, iat_var;
  bool pass() const {
    return len_mean.err <= 1 && len_var.err <= 1 && iat_mean.err <= 1 && iat_var.err <= 1;
  }
};

using Source = std::function<void(int packet, uint16_t &len, uint16_t &iat)>;

// One flow alone after reset, so its updates take the dither words from the seed on
Result run(unsigned k, int packets, const Source &source) {
  alu::Stats stats;
  alu::Dither dither;
  alu::RealFeature real_len, real_iat;
  Result result;
  for (int packet = 0; packet < packets; packet++) {
    uint16_t len = 0, iat = 0;
    source(packet, len, iat);
    uint32_t count = uint32_t(packet);
    if (packet == 0) {
      stats = alu::apply(alu::kInit, stats, len, 0, 0, k, dither);
      real_len = alu::RealFeature{double(len), 0};
      real_iat = alu::RealFeature{};
    } else {
      stats = alu::apply(alu::kUpdate, stats, len, iat, count, k, dither);
      real_len = alu::update_real(real_len, len, count, k);
      real_iat = alu::update_real(real_iat, iat, int64_t(count) - 1, k);
    }
    note(result.len_mean, std::ldexp(double(stats.len.mean), -17), real_len.mean, packet);
    note(result.len_var, stats.len.var.value(), real_len.var, packet);
    note(result.iat_mean, std::ldexp(double(stats.iat.mean), -17), real_iat.mean, packet);
    note(result.iat_var, stats.iat.var.value(), real_iat.var, packet);
  }
  return result;
}

void show(const char *what, const Worst &w) {
  std::printf("    %-9s rel %.3e at packet %5d (%.6g vs %.6g), %.1f%% of the bound\n", what, w.rel,
              w.packet, w.got, w.want, 100 * w.err);
}

}  // namespace

int main() {
  struct Case {
    std::string name;
    Source source;
    std::vector<unsigned> ks;
    int packets = kShortFlow;
  };
  std::mt19937 gen(1);
  std::vector<Case> cases;

  cases.push_back({"lengths uniform 64..98, IAT uniform 0..65535",
                   [&gen](int, uint16_t &len, uint16_t &iat) {
                     len = uint16_t(64 + gen() % 35);
                     iat = uint16_t(gen() & 0xFFFF);
                   },
                   {8, 10, 12}});
  cases.push_back({"lengths 1000 then 1000/1010 alternating, IAT 6,7,7",
                   [](int packet, uint16_t &len, uint16_t &iat) {
                     len = (packet == 0 || packet % 2) ? 1000 : 1010;
                     iat = (packet % 3 == 1) ? 6 : 7;
                   },
                   {8, 10, 11, 12}});
  cases.push_back({"line rate, IAT 6 or 7 at random (variance below one)",
                   [&gen](int, uint16_t &len, uint16_t &iat) {
                     len = 46;
                     iat = uint16_t(6 + (gen() % 4 == 0));
                   },
                   {8, 10, 12}});
  cases.push_back({"constant length 1500, constant IAT 120",
                   [](int, uint16_t &len, uint16_t &iat) {
                     len = 1500;
                     iat = 120;
                   },
                   {8, 10, 12}});
  cases.push_back({"extremes 0/65535 alternating, IAT 0 or 65535",
                   [&gen](int packet, uint16_t &len, uint16_t &iat) {
                     len = (packet % 2) ? 65535 : 0;
                     iat = (gen() & 1) ? 65535 : 0;
                   },
                   {8, 12}});
  cases.push_back({"rare bursts: length 64, one 9000 in 500, IAT 10 with spikes",
                   [&gen](int, uint16_t &len, uint16_t &iat) {
                     len = (gen() % 500 == 0) ? 9000 : 64;
                     iat = (gen() % 300 == 0) ? 50000 : 10;
                   },
                   {8, 12}});

  // Long flows, far into the exponential phase
  const std::vector<unsigned> long_ks = {8, 12};
  cases.push_back({"long: lengths 1000 then 1000/1010 alternating, IAT 6,7,7",
                   [](int packet, uint16_t &len, uint16_t &iat) {
                     len = (packet == 0 || packet % 2) ? 1000 : 1010;
                     iat = (packet % 3 == 1) ? 6 : 7;
                   },
                   long_ks, kLongFlow});
  cases.push_back({"long: IAT 0 or 1 at random (mean 1/2)",
                   [&gen](int, uint16_t &len, uint16_t &iat) {
                     len = uint16_t(64 + gen() % 35);
                     iat = uint16_t(gen() & 1);
                   },
                   long_ks, kLongFlow});
  cases.push_back({"long: IAT 0, 0, 1 repeating (mean 1/3)",
                   [](int packet, uint16_t &len, uint16_t &iat) {
                     len = 64;
                     iat = (packet % 3 == 2) ? 1 : 0;
                   },
                   long_ks, kLongFlow});
  cases.push_back({"long: IAT 1 with probability 1/4, else 0 (mean 1/4)",
                   [&gen](int, uint16_t &len, uint16_t &iat) {
                     len = 1500;
                     iat = uint16_t(gen() % 4 == 0);
                   },
                   long_ks, kLongFlow});
  cases.push_back({"long: IAT 1 in 7 (mean 1/7)",
                   [](int packet, uint16_t &len, uint16_t &iat) {
                     len = 64;
                     iat = (packet % 7 == 0) ? 1 : 0;
                   },
                   long_ks, kLongFlow});
  cases.push_back({"long: IAT 0, 1 or 2 at random (mean 1)",
                   [&gen](int, uint16_t &len, uint16_t &iat) {
                     len = uint16_t(64 + gen() % 1437);
                     iat = uint16_t(gen() % 3);
                   },
                   long_ks, kLongFlow});
  cases.push_back({"long: line rate, IAT 6 or 7 at random",
                   [&gen](int, uint16_t &len, uint16_t &iat) {
                     len = 46;
                     iat = uint16_t(6 + (gen() % 4 == 0));
                   },
                   long_ks, kLongFlow});
  cases.push_back({"long: lengths uniform 64..98, IAT uniform 0..65535",
                   [&gen](int, uint16_t &len, uint16_t &iat) {
                     len = uint16_t(64 + gen() % 35);
                     iat = uint16_t(gen() & 0xFFFF);
                   },
                   long_ks, kLongFlow});
  cases.push_back({"long: IAT 1000 for half the flow, then 1",
                   [](int packet, uint16_t &len, uint16_t &iat) {
                     len = (packet < kLongFlow / 2) ? 9000 : 64;
                     iat = (packet < kLongFlow / 2) ? 1000 : 1;
                   },
                   long_ks, kLongFlow});
  cases.push_back({"long: rare bursts, length 64 with one 9000 in 500, IAT 10 with spikes",
                   [&gen](int, uint16_t &len, uint16_t &iat) {
                     len = (gen() % 500 == 0) ? 9000 : 64;
                     iat = (gen() % 300 == 0) ? 50000 : 10;
                   },
                   long_ks, kLongFlow});

  int passed = 0, failed = 0;
  std::map<std::pair<int, unsigned>, Worst> worst;  // by flow length and k
  for (const Case &c : cases) {
    for (unsigned k : c.ks) {
      Result r = run(k, c.packets, c.source);
      std::printf("%s, k = %u, %d packets: %s\n", c.name.c_str(), k, c.packets,
                  r.pass() ? "ok" : "FAIL");
      show("len mean", r.len_mean);
      show("len var", r.len_var);
      show("iat mean", r.iat_mean);
      show("iat var", r.iat_var);
      Worst &group = worst[{c.packets, k}];
      for (const Worst *w : {&r.len_mean, &r.len_var, &r.iat_mean, &r.iat_var}) {
        if (w->err > group.err) {
          group = *w;
        }
      }
      (r.pass() ? passed : failed)++;
    }
  }

  std::printf("worst error, against 0.5%% relative or 2^-17 absolute:\n");
  for (const auto &[key, w] : worst) {
    std::printf("  %5d packets, k = %2u: rel %.3e, %.1f%% of the bound\n", key.first, key.second,
                w.rel, 100 * w.err);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
