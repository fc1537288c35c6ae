// Traffic, directed cases and error reporting for the parser testbench.
package kt_parser_tb_pkg;
  import kt_pkg::*;
  import kt_parser_ref_pkg::*;

  localparam int unsigned MaxReports = 20;

  class report_t;
    int unsigned errors;

    function void fail(string message);
      errors++;
      if (errors <= MaxReports) $display("ERROR %0t: %s", $time, message);
    endfunction

    function void check_value(string what, logic [KT_WIN_W-1:0] got, logic [KT_WIN_W-1:0] want);
      if (got !== want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
    endfunction

    function void check_meta(string where, kt_meta_t got, kt_meta_t want);
      string tag;
      tag = $sformatf("%s seq %0d", where, want.seq);
      check_value({tag, " seq"}, KT_WIN_W'(got.seq), KT_WIN_W'(want.seq));
      check_value({tag, " port"}, KT_WIN_W'(got.port), KT_WIN_W'(want.port));
      check_value({tag, " keyed"}, KT_WIN_W'(got.keyed), KT_WIN_W'(want.keyed));
      check_value({tag, " no_l4"}, KT_WIN_W'(got.no_l4), KT_WIN_W'(want.no_l4));
      check_value({tag, " parse_err"}, KT_WIN_W'(got.parse_err), KT_WIN_W'(want.parse_err));
      check_value({tag, " set"}, KT_WIN_W'(got.set), KT_WIN_W'(want.set));
      check_value({tag, " tag"}, KT_WIN_W'(got.tag), KT_WIN_W'(want.tag));
      check_value({tag, " proto"}, KT_WIN_W'(got.proto), KT_WIN_W'(want.proto));
      check_value({tag, " sport"}, KT_WIN_W'(got.sport), KT_WIN_W'(want.sport));
      check_value({tag, " dport"}, KT_WIN_W'(got.dport), KT_WIN_W'(want.dport));
      check_value({tag, " len"}, KT_WIN_W'(got.len), KT_WIN_W'(want.len));
      check_value({tag, " arrival"}, KT_WIN_W'(got.arrival), KT_WIN_W'(want.arrival));
      check_value({tag, " payload"}, got.payload, want.payload);
      check_value({tag, " pay_bytes"}, KT_WIN_W'(got.pay_bytes), KT_WIN_W'(want.pay_bytes));
      check_value({tag, " ent_m"}, KT_WIN_W'(got.ent_m), KT_WIN_W'(want.ent_m));
      check_value({tag, " ent_n"}, KT_WIN_W'(got.ent_n), KT_WIN_W'(want.ent_n));
      check_value({tag, " ent_thr"}, KT_WIN_W'(got.ent_thr), KT_WIN_W'(want.ent_thr));
      check_value({tag, " wexp"}, KT_WIN_W'(got.wexp), KT_WIN_W'(want.wexp));
      check_value({tag, " bank"}, KT_WIN_W'(got.bank), KT_WIN_W'(want.bank));
      check_value({tag, " bank_valid"}, KT_WIN_W'(got.bank_valid), KT_WIN_W'(want.bank_valid));
      if (got !== want) fail({tag, ": record differs"});
    endfunction
  endclass

  class traffic_t;
    rng_t            rng;
    builder_t        builder;
    ref_parser_t     ref_parser;
    ref_key_parser_t ref_key;
    report_t     report;
    frame_t      out                                                       [$];
    bit          port_mode;  // configuration the directed frames will meet
    bit          key_v6;

    function new(longint unsigned seed, report_t errors);
      rng        = new(seed);
      builder    = new();
      ref_parser = new();
      ref_key    = new();
      report     = errors;
    endfunction

    function frame_t make(string name, pkt_spec_t spec, logic [KT_USER_W-1:0] port);
      frame_t frame;
      frame = new();
      frame.name = name;
      frame.load(builder.build(spec, rng), port, rng);
      return frame;
    endfunction

    // Hand-worked outcome of a directed frame under the configuration it will
    // meet, so a builder slip cannot turn a case into a different one. No-L4 is
    // given as the class and checked together with keying. -1 skips a value,
    // and ports says whether nonzero ports are reported.
    function void intend(frame_t frame, int parse_err, int no_l4, int pay_bytes, int close_beat,
                         int late = 0, int len = -1, int proto = -1, int ports = -1);
      ref_result_t result;
      result = ref_parser.parse(frame, port_mode, key_v6);
      if (parse_err >= 0 && result.meta.parse_err != parse_err)
        report.fail({frame.name, ": parse_err not as intended"});
      if (no_l4 >= 0 && result.meta.no_l4 != (no_l4 && result.meta.keyed))
        report.fail({frame.name, ": no_l4 not as intended"});
      if (pay_bytes >= 0 && result.meta.pay_bytes != pay_bytes) begin
        report.fail($sformatf(
                    "%s: pay_bytes %0d, intended %0d", frame.name, result.meta.pay_bytes, pay_bytes
                    ));
      end
      if (close_beat >= 0 && result.close_beat != close_beat) begin
        report.fail($sformatf(
                    "%s: close beat %0d, intended %0d", frame.name, result.close_beat, close_beat));
      end
      if (result.late_faults != late) report.fail({frame.name, ": late faults not as intended"});
      if (len >= 0 && result.meta.len != len) report.fail({frame.name, ": length not as intended"});
      if (proto >= 0 && result.meta.proto != proto)
        report.fail({frame.name, ": protocol not as intended"});
      if (ports >= 0 && ((result.meta.sport != 0) != ports))
        report.fail({frame.name, ": ports not as intended"});
      out.push_back(frame);
    endfunction

    function pkt_spec_t tcp4(int unsigned payload);
      pkt_spec_t spec;
      spec = new();
      spec.set_ipv4(8'd6);
      spec.payload = payload;
      spec.src = rng.wide();
      spec.dst = rng.wide();
      spec.sport = 16'(rng.next());
      spec.dport = 16'(rng.next());
      return spec;
    endfunction

    function pkt_spec_t udp4(int unsigned payload);
      pkt_spec_t spec;
      spec = tcp4(payload);
      spec.set_ipv4(8'd17);
      return spec;
    endfunction

    function pkt_spec_t l4_6(logic [7:0] next_header, int unsigned payload);
      pkt_spec_t spec;
      spec = tcp4(payload);
      spec.set_ipv6(next_header);
      return spec;
    endfunction

    function pkt_spec_t raw(logic [15:0] type_field, int unsigned bytes);
      pkt_spec_t spec;
      spec = new();
      spec.set_raw(type_field);
      spec.payload = bytes;
      return spec;
    endfunction

    // Directed cases, each with its hand-worked outcome
    function void directed(logic [KT_USER_W-1:0] port);
      pkt_spec_t spec;
      frame_t    frame;

      // Plain stacks and tags
      intend(make("ipv4 tcp", tcp4(100), port), 0, 0, 32, 2, 0, 140, 6, 1);
      spec = udp4(50);
      spec.vlans = 1;
      intend(make("ipv4 udp one tag", spec, port), 0, 0, 32, 2, 0, 78);
      spec = l4_6(8'd6, 200);
      spec.vlans = 2;
      spec.tpid[0] = 16'h88A8;
      spec.doff = 8;
      intend(make("ipv6 tcp two tags", spec, port), 0, 0, 32, 3, 0, 272);
      spec = tcp4(60);
      spec.vlans = 2;
      spec.tpid[0] = 16'h88A8;
      spec.ihl = 15;
      spec.doff = 15;
      intend(make("ipv4 options tcp options", spec, port), 0, 0, 32, 5);
      spec = l4_6(8'd17, 20);
      intend(make("ipv6 udp", spec, port), 0, 0, 20, 2, 0, 68);
      spec = tcp4(0);
      spec.ihl = 7;
      spec.doff = 6;
      spec.pad_to = 0;
      intend(make("ipv4 options no payload", spec, port), 0, 0, 0, 2);

      // No L4
      spec = tcp4(100);
      spec.frag = 13'd185;
      spec.l4_header = 0;
      intend(make("non-first fragment", spec, port), 0, 1, 0, 1, 0, -1, 6, 0);
      spec = udp4(100);
      spec.frag = 13'h100;
      spec.l4_header = 0;
      intend(make("fragment offset 256", spec, port), 0, 1, 0, 1);
      spec = udp4(100);
      spec.frag = 13'h1000;
      spec.l4_header = 0;
      intend(make("fragment offset 4096", spec, port), 0, 1, 0, 1);
      spec = tcp4(40);
      spec.ip_flags = 3'b001;
      intend(make("first fragment", spec, port), 0, 0, 32, 2);
      intend(make("tcp no payload", tcp4(0), port), 0, 0, 0, 1);
      spec = tcp4(56);
      spec.set_ipv4(8'd1);
      intend(make("icmp echo", spec, port), 0, 1, 0, 1);
      intend(make("ipv6 icmp", l4_6(8'd58, 30), port), 0, 1, 0, 1, 0, -1, 58, 0);
      intend(make("ipv6 hop by hop", l4_6(8'd0, 30), port), 0, 1, 0, 1);

      // Not IP
      intend(make("arp", raw(16'h0806, 28), port), 0, 0, 0, 0, 0, 0);
      spec = tcp4(20);
      spec.vlans = 3;
      intend(make("third tag", spec, port), 0, 0, 0, 0, 0, 0);
      spec = raw(16'h88CC, 6);
      spec.pad_to = 0;
      intend(make("short non-ip", spec, port), 0, 0, 0, 0);

      // Other version than the key mode
      spec = key_v6 ? tcp4(10) : l4_6(8'd6, 10);
      intend(make("other ip version", spec, port), 0, 0, 10, -1);

      // Truncated frames
      spec = tcp4(100);
      spec.cut = 30;
      intend(make("cut in ipv4 header", spec, port), 1, 0, 0, 0, 0, 140);
      spec = tcp4(100);
      spec.cut = 44;
      intend(make("cut in tcp header", spec, port), 1, 0, 0, 1);
      spec = tcp4(100);
      spec.doff = 10;
      spec.cut = 60;
      intend(make("cut in tcp options", spec, port), 1, 0, 0, 1, 0, -1, 6, 0);
      spec = tcp4(100);
      spec.ihl = 10;
      spec.cut = 40;
      intend(make("cut in ipv4 options", spec, port), 1, 0, 0, 1, 0, -1, 0, 0);
      spec = udp4(100);
      spec.cut = 38;
      intend(make("cut in udp header", spec, port), 1, 0, 0, 1);
      spec = tcp4(0);
      spec.pad_to = 0;
      intend(make("ends at tcp header end", spec, port), 0, 0, 0, 1);
      spec = l4_6(8'd17, 10);
      spec.cut = 40;
      intend(make("cut in ipv6 header", spec, port), 1, 0, 0, 1, 0, 58);
      spec = raw(16'h0806, 40);
      spec.cut = 10;
      intend(make("cut in ethernet header", spec, port), 1, 0, 0, 0, 0, 0);
      spec = tcp4(10);
      spec.vlans = 1;
      spec.cut = 16;
      intend(make("cut in tag", spec, port), 1, 0, 0, 0, 0, 0);
      spec = tcp4(10);
      spec.cut = 15;
      intend(make("cut before ipv4 length", spec, port), 1, 0, 0, 0, 0, 0);

      // Payload shorter than the window
      spec = tcp4(10);
      spec.ip_len = 1000;
      spec.pad_to = 0;
      intend(make("frame shorter than window", spec, port), 0, 0, 10, 1, 0, 1000);
      intend(make("udp two bytes padded", udp4(2), port), 0, 0, 2, 1, 0, 30);
      intend(make("udp no payload", udp4(0), port), 0, 0, 0, 1);
      spec = tcp4(30);
      spec.ip_len = 20;
      intend(make("ipv4 length below headers", spec, port), 0, 0, 0, 1, 0, 20);

      // TKEEP faults
      frame = make("late tkeep fault", udp4(400), port);
      frame.keep[4] = 32'h7FFF_FFFF;
      frame.keep[9] = 32'hFFFF_0FFF;
      intend(frame, 0, 0, 32, 2, 2);
      frame = make("tkeep fault before push", udp4(400), port);
      frame.keep[1] = 32'hFFFF_FFFE;
      intend(frame, 1, 0, 0, 2, 0, -1, 17, 1);
      frame = make("tkeep fault on close beat", udp4(400), port);
      frame.keep[2] = 32'h0000_0000;
      frame.keep[6] = 32'h0000_0001;
      intend(frame, 1, 0, 0, 2, 1);
      frame = make("gap in last tkeep", tcp4(6), port);
      frame.keep[1] = 32'h0FFF_0FFF;
      intend(frame, 1, 0, 0, 1);
      frame = make("empty last tkeep", udp4(40), port);
      frame.keep[2] = '0;
      intend(frame, 1, 0, 0, 2);

      // Header checks
      spec = tcp4(20);
      spec.ihl = 4;
      intend(make("ihl below five", spec, port), 1, 0, 0, 1);
      spec = tcp4(20);
      spec.ihl = 0;
      intend(make("ihl zero", spec, port), 1, 0, 0, 1);
      spec = tcp4(20);
      spec.doff = 3;
      intend(make("tcp offset below five", spec, port), 1, 0, 0, 1, 0, -1, 6, 0);
      spec = tcp4(100);
      spec.ihl = 4;
      frame = make("ihl below five, later tkeep fault", spec, port);
      frame.keep[2] = 32'h0000_FFFF;
      intend(frame, 1, 0, 0, 1, 1);
      spec = tcp4(100);
      spec.doff = 2;
      frame = make("tcp offset below five, later tkeep fault", spec, port);
      frame.keep[2] = 32'hFFFF_FFFE;
      intend(frame, 1, 0, 0, 1, 1, -1, 6, 0);
      spec = l4_6(8'd6, 20);
      spec.ethertype = 16'h0800;
      intend(make("ipv6 header under ipv4 type", spec, port), 1, 0, 0, -1);
      spec = tcp4(20);
      spec.ethertype = 16'h86DD;
      intend(make("ipv4 header under ipv6 type", spec, port), 1, 0, 0, 1);
      spec = tcp4(20);
      spec.version = 4'd5;
      intend(make("ipv4 version five", spec, port), 1, 0, 0, 1);

      // IPv6 length saturation
      spec = l4_6(8'd17, 100);
      spec.ip_len = 65535;
      intend(make("ipv6 length 65535", spec, port), 0, 0, 32, 2, 0, 16'hFFFF);
      spec = l4_6(8'd17, 100);
      spec.ip_len = 65495;
      intend(make("ipv6 length 65495", spec, port), 0, 0, 32, 2, 0, 16'hFFFF);
      spec = l4_6(8'd17, 100);
      spec.ip_len = 65496;
      intend(make("ipv6 length 65496", spec, port), 0, 0, 32, 2, 0, 16'hFFFF);
    endfunction

    function pkt_spec_t random_spec();
      pkt_spec_t   spec;
      int unsigned pick;
      spec = tcp4(0);
      pick = rng.below(100);
      spec.vlans = (pick < 55) ? 0 : (pick < 80) ? 1 : (pick < 97) ? 2 : 3;
      for (int v = 0; v < 3; v++) begin
        spec.tpid[v] = rng.chance(50) ? 16'h8100 : rng.chance(90) ? 16'h88A8 : 16'(rng.next());
      end

      pick = rng.below(100);
      if (pick < 50) begin
        spec.set_ipv4(rng.chance(45) ? 8'd6 : rng.chance(70) ? 8'd17 : rng.chance(50
                      ) ? 8'd1 : 8'(rng.next()));
        if (rng.chance(25)) spec.ihl = rng.range(6, 15);
        if (rng.chance(3)) spec.ihl = rng.range(0, 4);
        if (rng.chance(10)) begin
          spec.frag = 13'(rng.next());
          spec.l4_header = rng.chance(20);
        end
        spec.ip_flags = 3'(rng.next());
      end else if (pick < 82) begin
        spec.set_ipv6(rng.chance(45) ? 8'd6 : rng.chance(70) ? 8'd17 : rng.chance(50
                      ) ? 8'd58 : 8'(rng.next()));
      end else if (pick < 92) begin
        spec.set_raw(rng.chance(50) ? 16'h0806 : 16'(rng.next()));
      end else if (pick < 96) begin
        spec.set_ipv4(8'd17);
        spec.ethertype = 16'h86DD;
      end else begin
        spec.set_ipv6(8'd6);
        spec.ethertype = 16'h0800;
      end
      if (rng.chance(2)) spec.version = 4'(rng.next());

      if (rng.chance(30)) spec.doff = rng.range(6, 15);
      if (rng.chance(3)) spec.doff = rng.range(0, 4);
      pick = rng.below(100);
      spec.payload = (pick < 30) ?
          rng.range(0, 8) : (pick < 70) ? rng.range(9, 64) : rng.range(65, 400);
      if (rng.chance(15)) spec.ip_len = rng.chance(50) ? rng.range(0, 100) : rng.range(0, 65535);
      spec.pad_to = rng.chance(80) ? 60 : 0;
      if (rng.chance(10)) spec.cut = rng.range(1, 120);
      return spec;
    endfunction

    // Hand-worked full key of a directed frame: kind, L4 state, protocol,
    // whether the ports are keyed, and the close beat. -1 skips a value.
    function void intend_key(frame_t frame, kt_frame_kind_e kind, int l4_state = -1,
                             int proto = -1, int ports = -1, int close_beat = -1,
                             int late = 0);
      ref_result_t result;
      result = ref_key.parse(frame, port_mode);
      if (result.kind != kind) begin
        report.fail($sformatf("%s: kind %s, intended %s", frame.name, result.kind.name(),
                              kind.name()));
      end
      if (l4_state >= 0 && result.key.l4_state != kt_l4_state_e'(l4_state)) begin
        report.fail($sformatf("%s: L4 state %0d, intended %0d", frame.name, result.key.l4_state,
                              l4_state));
      end
      if (proto >= 0 && result.key.proto != proto) begin
        report.fail($sformatf("%s: protocol %0d, intended %0d", frame.name, result.key.proto, proto
                    ));
      end
      if (ports >= 0 && (({result.key.sport, result.key.dport} != 0) != ports))
        report.fail({frame.name, ": ports not as intended"});
      if (close_beat >= 0 && result.close_beat != close_beat) begin
        report.fail($sformatf(
                    "%s: close beat %0d, intended %0d", frame.name, result.close_beat, close_beat));
      end
      if (result.late_faults != late) report.fail({frame.name, ": late faults not as intended"});
      out.push_back(frame);
    endfunction

    // IPv6 with the given extension headers, each as type and Hdr Ext Len
    function pkt_spec_t chain6(logic [7:0] final_next, int unsigned payload, int unsigned vlans,
                               logic [7:0] kinds[$], logic [7:0] units[$]);
      pkt_spec_t spec;
      spec = l4_6(final_next, payload);
      spec.vlans = vlans;
      foreach (kinds[i]) spec.add_ext(kinds[i], units[i]);
      return spec;
    endfunction

    // Directed cases of the full key, each with its hand-worked outcome
    function void directed_key(logic [KT_USER_W-1:0] port);
      pkt_spec_t spec;
      frame_t    frame;
      localparam int Present = KT_L4_PRESENT;
      localparam int Absent = KT_L4_ABSENT;
      localparam int Unknown = KT_L4_UNKNOWN;

      // IPv4
      intend_key(make("k ipv4 tcp", tcp4(100), port), KT_FRAME_IP, Present, 6, 1, 1);
      spec = udp4(50);
      spec.vlans = 1;
      intend_key(make("k ipv4 udp one tag", spec, port), KT_FRAME_IP, Present, 17, 1, 1);
      spec = tcp4(60);
      spec.vlans = 2;
      spec.ihl = 15;
      intend_key(make("k ipv4 options two tags", spec, port), KT_FRAME_IP, Present, 6, 1, 2);
      spec = tcp4(56);
      spec.set_ipv4(8'd1);
      intend_key(make("k ipv4 icmp", spec, port), KT_FRAME_IP, Absent, 1, 0, 1);
      spec = tcp4(100);
      spec.frag = 13'd185;
      spec.l4_header = 0;
      intend_key(make("k ipv4 non-first fragment", spec, port), KT_FRAME_IP, Absent, 6, 0, 1);
      spec = udp4(100);
      spec.frag = 13'h1000;
      spec.l4_header = 0;
      intend_key(make("k ipv4 fragment offset 4096", spec, port), KT_FRAME_IP, Absent, 17, 0, 1);
      spec = tcp4(40);
      spec.ip_flags = 3'b001;
      intend_key(make("k ipv4 first fragment", spec, port), KT_FRAME_IP, Present, 6, 1, 1);
      spec = tcp4(20);
      spec.doff = 2;
      intend_key(make("k ipv4 tcp offset below five", spec, port), KT_FRAME_IP, Present, 6, 1, 1);

      // IPv6 without extension headers
      intend_key(make("k ipv6 tcp", l4_6(8'd6, 40), port), KT_FRAME_IP, Present, 6, 1, 1);
      spec = l4_6(8'd17, 40);
      spec.vlans = 2;
      intend_key(make("k ipv6 udp ports across beats", spec, port), KT_FRAME_IP, Present, 17, 1, 2);
      intend_key(make("k ipv6 icmpv6", l4_6(8'd58, 30), port), KT_FRAME_IP, Absent, 58, 0, 1);
      spec = l4_6(8'd59, 0);
      spec.l4_header = 0;
      intend_key(make("k ipv6 no next header", spec, port), KT_FRAME_IP, Absent, 59, 0, 1);

      // Each extension header alone
      intend_key(make("k hop-by-hop", chain6(8'd6, 20, 0, '{8'd0}, '{8'd0}), port), KT_FRAME_IP,
                 Present, 6, 1, 2);
      intend_key(make("k routing", chain6(8'd17, 20, 1, '{8'd43}, '{8'd1}), port), KT_FRAME_IP,
                 Present, 17, 1, 2);
      intend_key(make("k fragment", chain6(8'd6, 20, 0, '{8'd44}, '{8'd0}), port), KT_FRAME_IP,
                 Present, 6, 1, 2);
      intend_key(make("k destination options", chain6(8'd6, 20, 2, '{8'd60}, '{8'd2}), port),
                 KT_FRAME_IP, Present, 6, 1, 2);
      intend_key(make("k options then icmpv6", chain6(8'd58, 20, 0, '{8'd60}, '{8'd0}), port),
                 KT_FRAME_IP, Absent, 58, 0, 1);
      intend_key(make("k options then no next", chain6(8'd59, 0, 0, '{8'd0}, '{8'd0}), port),
                 KT_FRAME_IP, Absent, 59, 0, 1);

      // Fragment headers of IPv6: the reserved byte is not a length
      intend_key(make("k fragment reserved byte", chain6(8'd6, 20, 0, '{8'd44}, '{8'd5}), port),
                 KT_FRAME_IP, Present, 6, 1, 2);
      spec = l4_6(8'd6, 20);
      spec.add_ext(8'd44, 8'd0, 13'd100);
      spec.l4_header = 0;
      intend_key(make("k ipv6 non-first fragment", spec, port), KT_FRAME_IP, Absent, 6, 0, 1);
      spec = chain6(8'd6, 20, 0, '{8'd0}, '{8'd0});
      spec.add_ext(8'd44, 8'd0, 13'd1);
      spec.add_ext(8'd60, 8'd0);
      intend_key(make("k non-first fragment before options", spec, port), KT_FRAME_IP, Absent,
                 60, 0, 2);
      spec = l4_6(8'd17, 20);
      spec.vlans = 2;
      spec.add_ext(8'd44, 8'd0, 13'd0);
      intend_key(make("k first fragment across beats", spec, port), KT_FRAME_IP, Present, 17, 1,
                 2);
      spec = l4_6(8'd17, 20);
      spec.vlans = 2;
      spec.add_ext(8'd44, 8'd0, 13'd8);
      spec.l4_header = 0;
      intend_key(make("k non-first fragment across beats", spec, port), KT_FRAME_IP, Absent, 17, 0,
                 2);
      spec = chain6(8'd6, 20, 2, '{8'd0, 8'd43, 8'd60, 8'd60}, '{8'd0, 8'd0, 8'd0, 8'd0});
      spec.add_ext(8'd44, 8'd3, 13'd0);
      intend_key(make("k fragment at a beat edge", spec, port), KT_FRAME_IP, Present, 6, 1, 3);

      // Chains at and past 56 bytes
      intend_key(make("k seven headers, two tags", chain6(8'd6, 40, 2,
                      '{8'd0, 8'd43, 8'd44, 8'd60, 8'd60, 8'd43, 8'd60},
                      '{8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0}), port),
                 KT_FRAME_IP, Present, 6, 1, 3);
      intend_key(make("k 56 bytes in two", chain6(8'd17, 40, 0, '{8'd60, 8'd43}, '{8'd3, 8'd2}),
                      port), KT_FRAME_IP, Present, 17, 1, 3);
      intend_key(make("k 56 bytes in one", chain6(8'd6, 40, 1, '{8'd0}, '{8'd6}), port),
                 KT_FRAME_IP, Present, 6, 1, 3);
      intend_key(make("k 56 bytes then options", chain6(8'd6, 40, 0,
                      '{8'd0, 8'd60, 8'd60, 8'd43}, '{8'd4, 8'd0, 8'd0, 8'd0}), port),
                 KT_FRAME_IP, Unknown, 43, 0, 3);
      intend_key(make("k 56 bytes then fragment", chain6(8'd6, 40, 2,
                      '{8'd60, 8'd44}, '{8'd6, 8'd0}), port),
                 KT_FRAME_IP, Unknown, 44, 0, 1);
      intend_key(make("k 64 bytes in one", chain6(8'd6, 40, 0, '{8'd60}, '{8'd7}), port),
                 KT_FRAME_IP, Unknown, 6, 0, 1);
      intend_key(make("k header runs past 56", chain6(8'd17, 40, 1,
                      '{8'd0, 8'd43, 8'd60}, '{8'd2, 8'd1, 8'd2}), port),
                 KT_FRAME_IP, Unknown, 17, 0, 3);
      intend_key(make("k eight fragment headers", chain6(8'd6, 40, 0,
                      '{8'd44, 8'd44, 8'd44, 8'd44, 8'd44, 8'd44, 8'd44, 8'd44},
                      '{8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0}), port),
                 KT_FRAME_IP, Unknown, 44, 0, 3);
      intend_key(make("k 56 bytes then icmpv6", chain6(8'd58, 40, 2, '{8'd43}, '{8'd6}), port),
                 KT_FRAME_IP, Absent, 58, 0, 1);

      // Truncated frames
      spec = l4_6(8'd6, 40);
      spec.cut = 50;
      intend_key(make("k cut in ipv6 addresses", spec, port), KT_FRAME_UNPARSED, -1, 0, 0, 1);
      spec = l4_6(8'd6, 40);
      spec.cut = 54;
      spec.pad_to = 0;
      intend_key(make("k cut after ipv6 header", spec, port), KT_FRAME_IP, Unknown, 6, 0, 1);
      spec = chain6(8'd6, 40, 0, '{8'd0}, '{8'd0});
      spec.cut = 55;
      intend_key(make("k cut in extension header", spec, port), KT_FRAME_IP, Unknown, 0, 0, 1);
      spec = chain6(8'd6, 40, 0, '{8'd44}, '{8'd0});
      spec.cut = 57;
      intend_key(make("k cut before fragment offset", spec, port), KT_FRAME_IP, Unknown, 44, 0, 1);
      spec = chain6(8'd17, 40, 2, '{8'd44}, '{8'd0});
      spec.cut = 64;
      intend_key(make("k cut at fragment offset", spec, port), KT_FRAME_IP, Unknown, 44, 0, 1);
      spec = chain6(8'd17, 40, 2, '{8'd44}, '{8'd0});
      spec.cut = 65;
      intend_key(make("k cut inside fragment offset", spec, port), KT_FRAME_IP, Unknown, 44, 0, 2);
      spec = chain6(8'd6, 40, 2, '{8'd0}, '{8'd0});
      spec.cut = 72;
      intend_key(make("k cut in ports", spec, port), KT_FRAME_IP, Unknown, 6, 0, 2);
      spec = l4_6(8'd6, 40);
      spec.vlans = 2;
      spec.cut = 64;
      intend_key(make("k cut at destination port", spec, port), KT_FRAME_IP, Unknown, 6, 0, 1);
      spec = l4_6(8'd6, 40);
      spec.vlans = 2;
      spec.cut = 65;
      intend_key(make("k cut inside destination port", spec, port), KT_FRAME_IP, Unknown, 6, 0, 2);
      spec = tcp4(40);
      spec.ihl = 8;
      spec.cut = 46;
      intend_key(make("k cut before ipv4 ports", spec, port), KT_FRAME_IP, Unknown, 6, 0, 1);
      spec = tcp4(40);
      spec.cut = 30;
      intend_key(make("k cut in ipv4 addresses", spec, port), KT_FRAME_UNPARSED, -1, 0, 0, 0);
      spec = raw(16'h0806, 40);
      spec.cut = 10;
      intend_key(make("k cut in ethernet header", spec, port), KT_FRAME_UNPARSED, -1, 0, 0, 0);
      spec = tcp4(10);
      spec.vlans = 1;
      spec.cut = 16;
      intend_key(make("k cut in tag", spec, port), KT_FRAME_UNPARSED, -1, 0, 0, 0);

      // Headers that cannot be keyed
      spec = tcp4(20);
      spec.version = 4'd5;
      intend_key(make("k ipv4 version five", spec, port), KT_FRAME_UNPARSED, -1, 0, 0, 0);
      spec = tcp4(20);
      spec.ihl = 4;
      intend_key(make("k ihl below five", spec, port), KT_FRAME_UNPARSED, -1, 0, 0, 0);
      spec = l4_6(8'd6, 20);
      spec.version = 4'd4;
      intend_key(make("k ipv6 version four", spec, port), KT_FRAME_UNPARSED, -1, 0, 0, 0);
      spec = tcp4(20);
      spec.ethertype = 16'h86DD;
      intend_key(make("k ipv4 header under ipv6 type", spec, port), KT_FRAME_UNPARSED, -1, 0, 0,
                 0);

      // Tags and other types
      spec = tcp4(20);
      spec.vlans = 3;
      intend_key(make("k three tags", spec, port), KT_FRAME_UNPARSED, -1, 0, 0, 0);
      spec = tcp4(20);
      spec.vlans = 3;
      spec.tpid[2] = 16'h88A8;
      intend_key(make("k three tags, s-tag last", spec, port), KT_FRAME_UNPARSED, -1, 0, 0, 0);
      intend_key(make("k arp", raw(16'h0806, 28), port), KT_FRAME_NON_IP, -1, 0, 0, 0);
      spec = raw(16'h88CC, 40);
      spec.vlans = 2;
      intend_key(make("k lldp two tags", spec, port), KT_FRAME_NON_IP, -1, 0, 0, 0);

      // TKEEP faults before and after the close beat
      frame = make("k tkeep fault before close", chain6(8'd6, 100, 0, '{8'd60}, '{8'd1}), port);
      frame.keep[1] = 32'hFFFF_FFFE;
      intend_key(frame, KT_FRAME_UNPARSED, -1, 0, 0, 2);
      frame = make("k tkeep fault after close", udp4(200), port);
      frame.keep[3] = 32'h7FFF_FFFF;
      intend_key(frame, KT_FRAME_IP, Present, 17, 1, 1, 1);
      frame = make("k tkeep fault on non-ip", raw(16'h0806, 28), port);
      frame.keep[0] = 32'hFFFF_0FFF;
      intend_key(frame, KT_FRAME_UNPARSED, -1, 0, 0, 0);
    endfunction

    // Every cut of four deep stacks, byte by byte
    function void cuts_key(logic [KT_USER_W-1:0] port);
      pkt_spec_t spec;
      for (int cut = 56; cut <= 90; cut++) begin
        spec = l4_6(8'd17, 40);
        spec.vlans = 2;
        spec.add_ext(8'd44, 8'd0, 13'(cut % 2));
        spec.add_ext(8'd60, 8'd0);
        spec.cut = cut;
        spec.pad_to = 0;
        out.push_back(make($sformatf("k cut edge fragment %0d", cut), spec, port));
      end
      for (int cut = 100; cut <= 124; cut++) begin
        spec = chain6(8'd6, 40, 0, '{8'd0, 8'd60, 8'd43, 8'd44, 8'd60, 8'd60, 8'd43},
                      '{8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0});
        spec.cut = cut;
        spec.pad_to = 0;
        out.push_back(make($sformatf("k cut 56 bytes %0d", cut), spec, port));
      end
      for (int cut = 1; cut <= 140; cut++) begin
        spec = chain6(8'd6, 40, 2, '{8'd0, 8'd44, 8'd60}, '{8'd1, 8'd0, 8'd2});
        spec.cut = cut;
        spec.pad_to = 0;
        out.push_back(make($sformatf("k cut v6 %0d", cut), spec, port));
      end
      for (int cut = 1; cut <= 100; cut++) begin
        spec = tcp4(40);
        spec.vlans = 1;
        spec.ihl = 12;
        spec.cut = cut;
        spec.pad_to = 0;
        out.push_back(make($sformatf("k cut v4 %0d", cut), spec, port));
      end
    endfunction

    // IPv6 with random extension headers, near and past the limit
    function pkt_spec_t random_key_spec();
      pkt_spec_t spec;
      spec = random_spec();
      if (spec.body == 6 && rng.chance(60)) begin
        int unsigned count;
        count = rng.chance(70) ? rng.range(1, 4) : rng.range(5, 9);
        for (int unsigned i = 0; i < count; i++) begin
          logic [7:0] kind;
          logic [7:0] units;
          logic [12:0] offset;
          case (rng.below(4))
            0: kind = 8'd0;
            1: kind = 8'd43;
            2: kind = 8'd44;
            default: kind = 8'd60;
          endcase
          units = rng.chance(70) ? 8'(rng.below(2)) : rng.chance(80) ? 8'(rng.range(2, 7)) :
              8'(rng.next());
          if (units > 8'd30) units = 8'd30;
          offset = rng.chance(75) ? 13'd0 : 13'(rng.next());
          spec.add_ext(kind, (kind == 8'd44 && rng.chance(70)) ? 8'd0 : units, offset);
        end
        if (rng.chance(15)) begin
          spec.proto = rng.chance(50) ? 8'd59 : 8'd58;
          spec.l4_header = 0;
        end
      end
      return spec;
    endfunction

    function frame_t random_key_frame(string phase);
      frame_t frame;
      frame = make(phase, random_key_spec(), KT_USER_W'(rng.next()));
      if (rng.chance(6)) begin
        int unsigned beat;
        beat = rng.below(frame.keep.size());
        frame.keep[beat] = rng.chance(50) ? KT_KEEP_W'(rng.next()) :
            frame.keep[beat] >> rng.range(1, 31);
      end
      return frame;
    endfunction

    // A random frame, now and then with a TKEEP fault
    function frame_t random_frame(string phase);
      frame_t frame;
      frame = make(phase, random_spec(), KT_USER_W'(rng.next()));
      if (rng.chance(6)) begin
        int unsigned beat;
        beat = rng.below(frame.keep.size());
        frame.keep[beat] = rng.chance(50) ? KT_KEEP_W'(rng.next()) :
            frame.keep[beat] >> rng.range(1, 31);
      end
      return frame;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // STREAM SOURCE AND PASS-THROUGH CHECK
  // ---------------------------------------------------------------------------
  localparam int unsigned BeatW = KT_USER_W + 1 + KT_KEEP_W + KT_DATA_W;

  typedef struct packed {
    logic                 valid;
    logic [KT_USER_W-1:0] user;
    logic                 last;
    logic [KT_KEEP_W-1:0] keep;
    logic [KT_DATA_W-1:0] data;
  } source_beat_t;

  // Beat for the next cycle, once the last one was taken or none was offered.
  // A new frame from frame_q, and each beat after a frame's first, waits a
  // cycle with chance gap_pct. An idle cycle has noise on the data and keeps
  // TUSER (user) as it was.
  function automatic source_beat_t next_source_beat(ref frame_t frame_q[$], ref frame_t frame,
                                                    ref int unsigned beat,
                                                    input logic [KT_USER_W-1:0] user,
                                                    input int unsigned gap_pct, input rng_t rng);
    source_beat_t next;
    if (frame == null && frame_q.size() > 0 && !rng.chance(gap_pct)) begin
      frame = frame_q.pop_front();
      beat  = 0;
    end
    if (frame != null && (beat == 0 || !rng.chance(gap_pct))) begin
      next.valid = 1'b1;
      next.data  = frame.data[beat];
      next.keep  = frame.keep[beat];
      next.user  = frame.user[beat];
      next.last  = (beat == frame.data.size() - 1);
    end else begin
      next.valid = 1'b0;
      next.data  = {8{rng.next()}};
      next.keep  = KT_KEEP_W'(rng.next());
      next.user  = user;
      next.last  = rng.chance(50);
    end
    return next;
  endfunction

  // m_pkt carries the accepted input beats in order and holds a beat while stalled
  class passthrough_t;
    logic [BeatW-1:0] beat_q[$];  // accepted, not out yet
    int unsigned      beats_done;
    bit               prev_stall;
    logic [BeatW-1:0] prev_beat;

    function void clear();
      beat_q.delete();
      prev_stall = 0;
    endfunction

    function void sample(report_t report, logic [BeatW-1:0] beat, logic valid, logic ready);
      if (prev_stall && (!valid || beat !== prev_beat))
        report.fail("m_pkt changed under backpressure");
      if (valid && ready) begin
        if (beat_q.size() == 0) report.fail("m_pkt beat nobody sent");
        else if (beat !== beat_q.pop_front())
          report.fail($sformatf("m_pkt beat %0d differs", beats_done));
        beats_done++;
      end
      prev_stall = valid && !ready;
      prev_beat  = beat;
    endfunction
  endclass

endpackage
