#include <cstdio>
#include <cstring>
#include <exception>
#include <fstream>
#include <random>
#include <string>

#include "ka_frames.h"
#include "ka_model.h"
#include "ka_rulegen.h"
#include "tb_pcap.h"

namespace {

void put32(std::ofstream &out, uint32_t value) { out.write(reinterpret_cast<const char *>(&value), 4); }

// Frames the model's generators build: the parser cases and frames aimed at
// the edges of every generated rule-set kind
void write_cases(const std::string &path, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<ka::frames::Spec> specs = ka::frames::parser_cases(rng);
  for (ka::gen::Kind kind : ka::gen::kinds()) {
    const ka::RuleList rules = ka::gen::generate(kind, 64, seed);
    for (const ka::Key &key : ka::frames::edge_keys(rules, rng, 120)) specs.push_back(ka::frames::spec_for_key(key, rng));
  }

  std::ofstream out(path, std::ios::binary);
  put32(out, 0xA1B2C3D4);
  put32(out, 0x00040002);
  put32(out, 0);
  put32(out, 0);
  put32(out, 65535);
  put32(out, 1);
  std::ofstream meta(path.substr(0, path.size() - 5) + ".meta");
  for (size_t i = 0; i < specs.size(); ++i) {
    const std::vector<uint8_t> bytes = ka::frames::build(specs[i]);
    put32(out, uint32_t(i));
    put32(out, 0);
    put32(out, uint32_t(bytes.size()));
    put32(out, uint32_t(bytes.size()));
    out.write(reinterpret_cast<const char *>(bytes.data()), std::streamsize(bytes.size()));
    meta << i << " port=" << unsigned(specs[i].port) << " label=" << (specs[i].label.empty() ? "-" : specs[i].label)
         << "\n";
  }
  if (!out || !meta) throw std::runtime_error("cannot write " + path);
  std::printf("%s: %zu frames\n", path.c_str(), specs.size());
}

}  // namespace

// Prints the model's key of every frame of a trace, frame numbers from 1, or
// writes the model's own frames as a trace
int main(int argc, char **argv) {
  try {
    if (argc == 4 && std::strcmp(argv[1], "--write-cases") == 0) {
      write_cases(argv[2], std::stoull(argv[3]));
      return 0;
    }
    if (argc != 2) {
      std::printf("usage: ka_keys TRACE.pcap | ka_keys --write-cases TRACE.pcap SEED\n");
      return 2;
    }
    const std::vector<tb::Frame> frames = tb::read_pcap(argv[1]);
    static const char *kinds[] = {"ip", "non_ip", "unparsed"};
    static const char *states[] = {"present", "absent", "unknown"};
    for (size_t i = 0; i < frames.size(); ++i) {
      const tb::Frame &frame = frames[i];
      const ka::Key key = ka::frame_key(frame.bytes, frame.keep_beat, frame.port, true);
      std::printf("%zu kind=%s port=%u ipv6=%u l4=%s proto=%u src=%016llx%016llx dst=%016llx%016llx sport=%u "
                  "dport=%u label=%s\n",
                  i + 1, kinds[unsigned(key.kind)], key.port, key.ipv6, states[unsigned(key.l4)], key.proto,
                  (unsigned long long)key.saddr.high, (unsigned long long)key.saddr.low,
                  (unsigned long long)key.daddr.high, (unsigned long long)key.daddr.low, key.sport, key.dport,
                  frame.label.empty() ? "-" : frame.label.c_str());
    }
  } catch (const std::exception &error) {
    std::printf("error: %s\n", error.what());
    return 1;
  }
  return 0;
}
