#include "tb_util.h"

#include <algorithm>

namespace tb {

void start(Env &env, uint32_t ctrl) {
  env.wait_sweep();
  if (ctrl != kt::kCtrlReset && env.write(kCtrl, ctrl)) env.error("CTRL write 0x%08x got PSLVERR", ctrl);
}

size_t run(Env &env, const std::vector<Frame> &frames) {
  const size_t first = env.verdict_log().size();
  env.send(frames);
  env.drain();
  env.expect(env.verdict_log().size() - first == frames.size(), "%zu frames sent, %zu verdicts received",
             frames.size(), env.verdict_log().size() - first);
  return first;
}

void expect_classes(Env &env, const std::vector<Frame> &frames, size_t first,
                    const std::function<bool(const Frame &, Class &)> &classify) {
  const std::vector<kt::Verdict> &log = env.verdict_log();
  for (size_t i = 0; i < frames.size(); ++i) {
    Class want = Class::keyed;
    if (!classify(frames[i], want)) continue;
    if (first + i >= log.size()) {
      env.error("frame %zu (%s) has no verdict", i, frames[i].label.c_str());
      continue;
    }
    const kt::Verdict &v = log[first + i];
    bool ok = true;
    switch (want) {
      case Class::keyed:
        ok = !v.not_keyed && !v.no_l4 && !v.parse_error;
        break;
      case Class::no_l4:
        ok = !v.not_keyed && v.no_l4 && !v.parse_error;
        break;
      case Class::not_keyed:
        ok = v.not_keyed && !v.no_l4 && !v.parse_error;
        break;
      case Class::parse_error:
        ok = v.not_keyed && !v.no_l4 && v.parse_error;
        break;
      case Class::unkeyed:
        ok = v.not_keyed && !v.no_l4;
        break;
    }
    if (ok && v.not_keyed && v.flow != 0) ok = false;
    if (!ok) {
      static const char *names[] = {"keyed", "no-L4", "not keyed", "parse error", "not keyed"};
      env.error("frame %zu (%s): expected %s, verdict flags no_l4 %d not_keyed %d parse_error %d flow %u", i,
                frames[i].label.c_str(), names[int(want)], v.no_l4, v.not_keyed, v.parse_error, v.flow);
    }
  }
}

void read_all_counters(Env &env) {
  for (uint16_t addr = kRxPkts; addr <= kExports; addr = uint16_t(addr + kCounterStride)) {
    env.read(addr);
    env.read(uint16_t(addr + kCounterHigh));
  }
  env.read(kOccupancy);
  env.read(kInflight);
  env.read(kStatus);
}

bool starts_with(const std::string &text, const std::string &prefix) { return text.rfind(prefix, 0) == 0; }

bool contains(const std::string &text, const std::string &part) { return text.find(part) != std::string::npos; }

unsigned ipv4_length(const Frame &frame) {
  if (frame.bytes.size() < 18) return 0;
  return unsigned(frame.bytes[16]) << 8 | frame.bytes[17];
}

std::vector<Frame> frames_with_port(std::vector<Frame> frames, uint8_t port) {
  for (Frame &frame : frames) frame.port = port;
  return frames;
}

uint64_t check_flow_lives(Env &env) {
  const std::vector<kt::Verdict> &verdicts = env.verdict_log();
  const std::vector<kt::ExportRecord> &exports = env.export_log();
  std::vector<uint32_t> life(kt::kPairs, 0);
  std::vector<int64_t> victim(kt::kPairs, -1);
  size_t next = 0;

  auto apply = [&](size_t index) {
    const kt::Verdict &v = verdicts[index];
    if (v.seq != uint16_t(index)) env.error("verdict %zu carries seq %u", index, v.seq);
    if (v.not_keyed) return;
    const unsigned flow = v.flow % kt::kPairs;
    if (v.new_flow) {
      if (v.victim) {
        if (life[flow] == 0) env.error("verdict %zu: victim flag, but flow %u held no live flow", index, flow);
        victim[flow] = life[flow];
      } else if (life[flow] != 0) {
        env.error("verdict %zu: new flow into flow index %u, which holds a live flow without a victim flag", index,
                  flow);
      }
      life[flow] = 1;
    } else {
      if (v.victim) env.error("verdict %zu: victim flag without the new-flow flag", index);
      if (life[flow] == 0) env.error("verdict %zu: hit on flow index %u, which holds no live flow", index, flow);
      life[flow] = std::min<uint32_t>(life[flow] + 1, 0xFFFF);
    }
  };

  for (size_t e = 0; e < exports.size(); ++e) {
    const kt::ExportRecord &record = exports[e];
    const uint64_t position = env.export_positions()[e];
    if (position > verdicts.size()) {
      env.error("export %zu: next_seq %llu is past the %zu verdicts seen", e, (unsigned long long)position,
                verdicts.size());
      break;
    }
    while (next < position) apply(next++);
    const unsigned flow = record.flow % kt::kPairs;
    if (record.reason == kt::ExportReason::evicted) {
      if (victim[flow] < 0 || position == 0 || !verdicts[position - 1].victim || verdicts[position - 1].flow != flow) {
        env.error("export %zu: eviction of flow %u with next_seq %llu has no victim verdict just before it", e, flow,
                  (unsigned long long)position);
      } else if (record.count != victim[flow]) {
        env.error("export %zu: evicted flow %u has count %u, its life had %lld packets", e, flow, record.count,
                  (long long)victim[flow]);
      }
      victim[flow] = -1;
    } else {
      if (life[flow] == 0) {
        env.error("export %zu: %s flow %u, which holds no live flow at next_seq %llu", e,
                  record.reason == kt::ExportReason::aged ? "aged" : "flushed", flow, (unsigned long long)position);
      } else if (record.count != life[flow]) {
        env.error("export %zu: flow %u exported with count %u, its life had %u packets", e, flow, record.count,
                  life[flow]);
      }
      life[flow] = 0;
    }
  }
  while (next < verdicts.size()) apply(next++);
  for (unsigned flow = 0; flow < kt::kPairs; ++flow)
    if (victim[flow] >= 0) env.error("victim verdict for flow %u without its eviction export", flow);

  uint64_t live = 0;
  for (uint32_t count : life) live += count;
  return live;
}

void feed(Env &env, const std::vector<Frame> &frames, const std::function<bool()> &done, uint64_t limit,
          size_t low_water) {
  const uint64_t end = env.cycle() + limit;
  size_t index = 0;
  while (!done()) {
    if (env.cycle() >= end) {
      env.error("traffic ran %llu cycles without reaching its goal", (unsigned long long)limit);
      return;
    }
    while (env.source_pending() < low_water) env.send(frames[index++ % frames.size()]);
    env.step(8);
  }
}

void inject_keep_faults(std::vector<Frame> &frames, std::mt19937_64 &rng, double probability) {
  for (Frame &frame : frames) {
    if (std::uniform_real_distribution<double>(0, 1)(rng) >= probability) continue;
    const unsigned beat = unsigned(rng() % frame.beats());
    uint32_t keep = uint32_t(rng());
    while (keep_is_legal(frame, beat, keep)) keep = uint32_t(rng()) & uint32_t(rng());
    frame.keep_beat = int(beat);
    frame.keep_value = keep;
    frame.label += "_keep_fault";
  }
}

std::vector<Frame> slice(const std::vector<Frame> &frames, size_t first, size_t count) {
  first = std::min(first, frames.size());
  return std::vector<Frame>(frames.begin() + long(first),
                            frames.begin() + long(std::min(frames.size(), first + count)));
}

std::vector<kt::ExportRecord> exports_of(const Env &env, kt::ExportReason reason, size_t first) {
  std::vector<kt::ExportRecord> out;
  const std::vector<kt::ExportRecord> &log = env.export_log();
  for (size_t i = first; i < log.size(); ++i)
    if (log[i].reason == reason) out.push_back(log[i]);
  return out;
}

}  // namespace tb
