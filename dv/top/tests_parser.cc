#include "tb_util.h"

namespace tb {

namespace {

const uint32_t kCtrlV4 = kt::kCtrlReset;
const uint32_t kCtrlV6 = kt::kCtrlReset | 2u;

// Runs a trace once per CTRL value, with a flush between runs so every flow
// starts fresh, and returns the first verdict index of each run
std::vector<size_t> run_configs(Env &env, const std::vector<Frame> &frames, const std::vector<uint32_t> &ctrls) {
  std::vector<size_t> firsts;
  env.wait_sweep();
  for (uint32_t ctrl : ctrls) {
    if (env.write(kCtrl, ctrl)) env.error("CTRL write 0x%08x got PSLVERR", ctrl);
    env.set_pacing(Pacing::random_gaps, 2.0);
    firsts.push_back(run(env, frames));
    read_all_counters(env);
    env.flush_and_wait(200000);
    env.drain();
  }
  return firsts;
}

bool parse_cut(const std::string &label, const std::string &prefix, unsigned &cut) {
  if (!starts_with(label, prefix)) return false;
  cut = unsigned(std::stoul(label.substr(prefix.size())));
  return true;
}

}  // namespace

TB_TEST(basic, smoke) {
  env.set_watchdog(60000);
  const std::vector<Frame> frames = env.pcap("smoke");
  env.send(frames);
  env.drain();
  env.expect(env.verdicts_seen() == frames.size(), "%zu frames, %llu verdicts", frames.size(),
             (unsigned long long)env.verdicts_seen());
  for (const kt::Verdict &v : env.verdict_log())
    env.expect(v.no_program && v.cls == 0 && v.action == 0, "verdict %u: without a program expected no-program, "
               "class 0 and action 0", v.seq);
  for (size_t i = 0; i < env.verdict_log().size(); ++i)
    env.expect(env.verdict_log()[i].seq == i, "verdict %zu carries seq %u", i, env.verdict_log()[i].seq);
  read_all_counters(env);
}

TB_TEST(parser, parser_vlan) {
  const std::vector<Frame> frames = env.pcap("parser_vlan");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4, kCtrlV6});
  for (int v6 = 0; v6 < 2; ++v6) {
    expect_classes(env, frames, firsts[v6], [&](const Frame &frame, Class &want) {
      const bool three = starts_with(frame.label, "vlan3");
      const bool ipv6 = contains(frame.label, "ipv6");
      want = (three || ipv6 != bool(v6)) ? Class::not_keyed : Class::keyed;
      return true;
    });
  }
}

TB_TEST(parser, parser_ipv4_options) {
  const std::vector<Frame> frames = env.pcap("parser_ipv4_options");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4});
  expect_classes(env, frames, firsts[0], [](const Frame &, Class &want) {
    want = Class::keyed;
    return true;
  });
}

TB_TEST(parser, parser_ipv6) {
  const std::vector<Frame> frames = env.pcap("parser_ipv6");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV6, kCtrlV4});
  expect_classes(env, frames, firsts[0], [](const Frame &frame, Class &want) {
    if (starts_with(frame.label, "ipv4")) want = Class::not_keyed;
    else if (frame.label == "ipv6_tcp" || frame.label == "ipv6_udp" || frame.label == "ipv6_tcp_fields") want = Class::keyed;
    else want = Class::no_l4;
    return true;
  });
  expect_classes(env, frames, firsts[1], [](const Frame &frame, Class &want) {
    want = starts_with(frame.label, "ipv4") ? Class::keyed : Class::not_keyed;
    return true;
  });
}

TB_TEST(parser, parser_tcp_options) {
  const std::vector<Frame> frames = env.pcap("parser_tcp_options");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4, ctrl_value(0, 0, 1, 5, 9)});
  for (size_t first : firsts)
    expect_classes(env, frames, first, [](const Frame &, Class &want) {
      want = Class::keyed;
      return true;
    });
}

TB_TEST(parser, parser_udp) {
  const std::vector<Frame> frames = env.pcap("parser_udp");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4, ctrl_value(0, 0, 2, 8, 12)});
  for (size_t first : firsts)
    expect_classes(env, frames, first, [](const Frame &, Class &want) {
      want = Class::keyed;
      return true;
    });
}

TB_TEST(parser, parser_udp_padded) {
  const std::vector<Frame> frames = env.pcap("parser_udp_padded");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4});
  expect_classes(env, frames, firsts[0], [](const Frame &, Class &want) {
    want = Class::keyed;
    return true;
  });

  // Padding is never payload: fewer than 8 real bytes leave the 64-bit window invalid
  const std::vector<kt::Verdict> &log = env.verdict_log();
  for (size_t i = 0; i < frames.size(); ++i) {
    if (!starts_with(frames[i].label, "udp_padded_")) continue;
    const unsigned size = unsigned(std::stoul(frames[i].label.substr(11)));
    const kt::Verdict &v = log[firsts[0] + i];
    env.expect(v.entropy_invalid == (size < 8), "frame %zu (%s): entropy invalid flag %d", i, frames[i].label.c_str(),
               v.entropy_invalid);
  }
}

TB_TEST(parser, parser_fragment) {
  const std::vector<Frame> frames = env.pcap("parser_fragment");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4});
  expect_classes(env, frames, firsts[0], [](const Frame &frame, Class &want) {
    want = contains(frame.label, "nonfirst") ? Class::no_l4 : Class::keyed;
    return true;
  });
}

TB_TEST(parser, parser_icmp) {
  const std::vector<Frame> frames = env.pcap("parser_icmp");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4, kCtrlV6});
  expect_classes(env, frames, firsts[0], [](const Frame &, Class &want) {
    want = Class::no_l4;
    return true;
  });
  expect_classes(env, frames, firsts[1], [](const Frame &, Class &want) {
    want = Class::not_keyed;
    return true;
  });
  for (size_t i = 0; i < frames.size(); ++i) {
    const kt::Verdict &v = env.verdict_log()[firsts[0] + i];
    env.expect(v.entropy_invalid, "frame %zu (%s): a packet without L4 header has no payload", i,
               frames[i].label.c_str());
  }
}

TB_TEST(parser, parser_non_ip) {
  const std::vector<Frame> frames = env.pcap("parser_non_ip");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4, kCtrlV6});
  for (size_t first : firsts)
    expect_classes(env, frames, first, [](const Frame &, Class &want) {
      want = Class::not_keyed;
      return true;
    });
}

TB_TEST(parser, parser_ip_version) {
  const std::vector<Frame> frames = env.pcap("parser_ip_version");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4, kCtrlV6});
  for (int v6 = 0; v6 < 2; ++v6) {
    expect_classes(env, frames, firsts[v6], [&](const Frame &frame, Class &want) {
      if (frame.label == "good") want = v6 ? Class::not_keyed : Class::keyed;
      else if (frame.label == "v4_type_version4" || frame.label == "v6_type_version6") return false;
      else want = Class::parse_error;
      return true;
    });
  }
}

TB_TEST(parser, parser_truncated) {
  const std::vector<Frame> frames = env.pcap("parser_truncated");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4, kCtrlV6});
  for (int v6 = 0; v6 < 2; ++v6) {
    expect_classes(env, frames, firsts[v6], [&](const Frame &frame, Class &want) {
      unsigned cut = 0;
      if (parse_cut(frame.label, "tcp4_cut", cut)) {
        // Ethernet 14, IPv4 20, TCP 20
        want = cut < 54 ? Class::parse_error : (v6 ? Class::not_keyed : Class::keyed);
      } else if (parse_cut(frame.label, "udp6_cut", cut)) {
        // Ethernet 14, IPv6 40, UDP 8
        if (cut < 62) want = Class::parse_error;
        else want = v6 ? Class::keyed : Class::not_keyed;
      } else if (parse_cut(frame.label, "vlan2_cut", cut)) {
        // Ethernet and two tags 22, IPv4 20, UDP 8
        want = cut < 50 ? Class::parse_error : (v6 ? Class::not_keyed : Class::keyed);
      } else {
        return false;
      }
      return true;
    });
  }
}

TB_TEST(parser, parser_short_window) {
  const std::vector<Frame> frames = env.pcap("parser_short_window");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4, ctrl_value(0, 0, 2, 4, 8)});
  for (size_t first : firsts)
    expect_classes(env, frames, first, [](const Frame &frame, Class &want) {
      want = starts_with(frame.label, "ipv6") ? Class::not_keyed : Class::keyed;
      return true;
    });

  // 6 payload bytes received of 1,460 claimed: the 64-bit window is not filled
  for (size_t i = 0; i < frames.size(); ++i)
    if (frames[i].label == "tcp_claims_1500")
      env.expect(env.verdict_log()[firsts[0] + i].entropy_invalid,
                 "a frame shorter than the window it claims must have no entropy estimate");
}

TB_TEST(parser, parser_late_keep) {
  const std::vector<Frame> frames = env.pcap("parser_late_keep");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4});
  expect_classes(env, frames, firsts[0], [](const Frame &frame, Class &want) {
    // The record forms on beat 2 for the long TCP and the UDP frames (32 payload
    // bytes received), and on beat 1 (TLAST) for the short TCP frame
    const unsigned record_beat = starts_with(frame.label, "short") ? 1 : 2;
    if (frame.keep_beat < 0) want = Class::keyed;
    else want = unsigned(frame.keep_beat) <= record_beat ? Class::parse_error : Class::keyed;
    return true;
  });

  // Faults after the record: beats 20, 46, 3, 5 and 6 of the long frames, 3 to 5 of the UDP frames
  const uint32_t late = env.read(kLateKeep);
  env.expect(late == 8, "LATE_KEEP %u, expected 8", late);
}

TB_TEST(parser, parser_ipv6_jumbo_len) {
  const std::vector<Frame> frames = env.pcap("parser_ipv6_jumbo_len");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV6, kCtrlV4});
  expect_classes(env, frames, firsts[0], [](const Frame &frame, Class &want) {
    want = starts_with(frame.label, "ipv4") ? Class::not_keyed : Class::keyed;
    return true;
  });
  expect_classes(env, frames, firsts[1], [](const Frame &frame, Class &want) {
    want = starts_with(frame.label, "ipv4") ? Class::keyed : Class::not_keyed;
    return true;
  });

  // Saturating lengths are counted in either key mode: 65,496 and 65,535 per run
  env.drain();
  const uint32_t saturated = env.read(kLenSat);
  env.expect(saturated == 8, "LEN_SAT %u after two runs with two saturating IPv6 lengths each of two protocols",
             saturated);
}

TB_TEST(parser, parser_no_payload) {
  const std::vector<Frame> frames = env.pcap("parser_no_payload");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4, ctrl_value(0, 0, 2, 8, 10)});
  for (size_t first : firsts) {
    expect_classes(env, frames, first, [](const Frame &frame, Class &want) {
      want = frame.label == "udp6_empty" ? Class::not_keyed : Class::keyed;
      return true;
    });
    for (size_t i = 0; i < frames.size(); ++i) {
      const kt::Verdict &v = env.verdict_log()[first + i];
      env.expect(v.entropy_invalid && v.entropy == 0xFF && !v.entropy_low,
                 "frame %zu (%s): no payload must give an invalid estimate (0xFF, not low)", i, frames[i].label.c_str());
    }
  }
}

TB_TEST(parser, parser_short_payload) {
  const std::vector<Frame> frames = env.pcap("parser_short_payload");
  const std::vector<uint32_t> ctrls = {ctrl_value(0, 0, 0, 8, 10), ctrl_value(0, 0, 1, 6, 10),
                                       ctrl_value(0, 0, 2, 4, 10)};
  const std::vector<size_t> firsts = run_configs(env, frames, ctrls);
  for (size_t run_index = 0; run_index < firsts.size(); ++run_index) {
    const unsigned window_bits = 64u << run_index;
    for (size_t i = 0; i < frames.size(); ++i) {
      const std::string &label = frames[i].label;
      const size_t at = label.find("_pay");
      if (at == std::string::npos) continue;
      const unsigned size = unsigned(std::stoul(label.substr(at + 4)));
      const bool invalid = 8 * std::min(size, 32u) < window_bits;
      const kt::Verdict &v = env.verdict_log()[firsts[run_index] + i];
      env.expect(v.entropy_invalid == invalid, "m = %u, %s: entropy invalid %d", window_bits, label.c_str(),
                 v.entropy_invalid);
    }
  }
}

TB_TEST(parser, entropy_payloads) {
  const std::vector<Frame> frames = env.pcap("entropy_payloads");
  run_configs(env, frames, {ctrl_value(0, 0, 0, 8, 10), ctrl_value(0, 0, 1, 4, 10), ctrl_value(0, 0, 2, 6, 10)});
  if (env.write(kEntThr, 0xC000)) env.error("ENT_THR write got PSLVERR");
  run_configs(env, frames, {ctrl_value(0, 0, 2, 8, 10)});
}

TB_TEST(parser, parser_port_mode) {
  const std::vector<Frame> frames = env.pcap("parser_port_mode");
  const std::vector<size_t> firsts = run_configs(env, frames, {kCtrlV4, kCtrlV4 | 1u});

  // 1x100G: the port is not in the key, so equal 5-tuples share a flow
  const std::vector<kt::Verdict> &log = env.verdict_log();
  for (size_t i = 0; i < frames.size(); ++i) {
    for (size_t j = i + 1; j < frames.size(); ++j) {
      std::vector<uint8_t> a(frames[i].bytes.begin() + 26, frames[i].bytes.begin() + 38);
      std::vector<uint8_t> b(frames[j].bytes.begin() + 26, frames[j].bytes.begin() + 38);
      if (a != b) continue;
      env.expect(log[firsts[0] + i].flow == log[firsts[0] + j].flow, "1x100G: frames %zu and %zu share a 5-tuple "
                 "but got flows %u and %u", i, j, log[firsts[0] + i].flow, log[firsts[0] + j].flow);
    }
  }
}

}  // namespace tb
