// Frame builder and reference header parser for the parser testbench.
package kt_parser_ref_pkg;
  import kt_pkg::*;

  typedef logic [7:0] byte_q_t[$];

  localparam int unsigned BeatBytes = KT_DATA_W / 8;
  localparam logic [31:0] PolyIeee = 32'hEDB8_8320;
  localparam logic [31:0] PolyCastagnoli = 32'h82F6_3B78;

  // ---------------------------------------------------------------------------
  // RANDOM NUMBERS
  // ---------------------------------------------------------------------------
  // A local xorshift keeps the streams equal in every simulator
  class rng_t;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ seed;
      if (state == 0) state = 64'd1;
      void'(next());
    endfunction

    function logic [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned n);
      return (n == 0) ? 0 : next() % n;
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + below(hi - lo + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [127:0] wide();
      return {next(), next(), next(), next()};
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // CRC, BIT BY BIT
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] crc_reflected(byte_q_t message, logic [31:0] poly);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (message[i]) begin
      crc = crc ^ {24'h0, message[i]};
      for (int b = 0; b < 8; b++) begin
        if (crc[0]) crc = (crc >> 1) ^ poly;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // ---------------------------------------------------------------------------
  // PACKET DESCRIPTION
  // ---------------------------------------------------------------------------
  class pkt_spec_t;
    int unsigned         vlans;  // tags ahead of the ethertype
    logic        [ 15:0] tpid                                                    [3];
    logic        [ 15:0] ethertype;
    int unsigned         body;  // 4: IPv4 header, 6: IPv6 header, else raw bytes
    logic        [  3:0] version;
    int unsigned         ihl;
    logic        [  2:0] ip_flags;
    logic        [ 12:0] frag;
    logic        [  7:0] proto;
    bit                  l4_header;  // write a TCP or UDP header
    int unsigned         doff;
    int unsigned         payload;  // L4 payload bytes in the frame
    int                  ip_len;  // IP length field, -1 for the true value
    int unsigned         pad_to;
    int                  cut;  // frame length after truncation, -1 for none
    logic        [127:0] src;
    logic        [127:0] dst;
    logic        [ 15:0] sport;
    logic        [ 15:0] dport;
    logic        [  7:0] ext_type  [$];  // IPv6 extension headers in order, proto follows the last
    logic        [  7:0] ext_units [$];  // Hdr Ext Len, the reserved byte of a fragment header
    logic        [ 12:0] ext_offset[$];  // fragment offset of a fragment header

    function new();
      vlans     = 0;
      tpid[0]   = 16'h8100;
      tpid[1]   = 16'h8100;
      tpid[2]   = 16'h8100;
      ethertype = 16'h0800;
      body      = 4;
      version   = 4'd4;
      ihl       = 5;
      ip_flags  = 3'b000;
      frag      = '0;
      proto     = 8'd6;
      l4_header = 1'b1;
      doff      = 5;
      payload   = 0;
      ip_len    = -1;
      pad_to    = 60;
      cut       = -1;
      src       = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;
      dst       = 128'h2001_0db8_0000_0000_0000_0000_0000_0002;
      sport     = 16'd1234;
      dport     = 16'd80;
    endfunction

    function void set_ipv4(logic [7:0] protocol);
      ethertype = 16'h0800;
      body      = 4;
      version   = 4'd4;
      proto     = protocol;
      l4_header = (protocol == 8'd6) || (protocol == 8'd17);
    endfunction

    function void set_ipv6(logic [7:0] next_header);
      ethertype = 16'h86DD;
      body      = 6;
      version   = 4'd6;
      proto     = next_header;
      l4_header = (next_header == 8'd6) || (next_header == 8'd17);
    endfunction

    function void set_raw(logic [15:0] type_field);
      ethertype = type_field;
      body      = 0;
      l4_header = 1'b0;
    endfunction

    function void add_ext(logic [7:0] kind, logic [7:0] units, logic [12:0] offset = '0);
      ext_type.push_back(kind);
      ext_units.push_back(units);
      ext_offset.push_back(offset);
    endfunction

    function int unsigned ext_bytes();
      int unsigned total;
      total = 0;
      foreach (ext_type[i]) total += (ext_type[i] == 8'd44) ? 8 : 8 * (int'(ext_units[i]) + 1);
      return total;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // FRAME ON THE BUS
  // ---------------------------------------------------------------------------
  class frame_t;
    logic  [KT_DATA_W-1:0] data [$];
    logic  [KT_KEEP_W-1:0] keep [$];
    logic  [KT_USER_W-1:0] user [$];
    string                 name;

    // Lanes past the end of the frame get noise, later beats a random TUSER
    function void load(byte_q_t bytes, logic [KT_USER_W-1:0] port, rng_t rng);
      int unsigned count;
      data.delete();
      keep.delete();
      user.delete();
      count = (bytes.size() + BeatBytes - 1) / BeatBytes;
      if (count == 0) count = 1;
      for (int unsigned b = 0; b < count; b++) begin
        logic [KT_DATA_W-1:0] beat;
        logic [KT_KEEP_W-1:0] lanes;
        beat  = '0;
        lanes = '0;
        for (int unsigned j = 0; j < BeatBytes; j++) begin
          int unsigned index;
          index = b * BeatBytes + j;
          if (index < bytes.size()) begin
            beat[8*j+:8] = bytes[index];
            lanes[j] = 1'b1;
          end else begin
            beat[8*j+:8] = rng.next();
          end
        end
        data.push_back(beat);
        keep.push_back(lanes);
        user.push_back((b == 0) ? port : KT_USER_W'(rng.next()));
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // FRAME BUILDER
  // ---------------------------------------------------------------------------
  class builder_t;
    byte_q_t bytes;

    function void add8(logic [7:0] value);
      bytes.push_back(value);
    endfunction

    function void add16(logic [15:0] value);
      bytes.push_back(value[15:8]);
      bytes.push_back(value[7:0]);
    endfunction

    function void add32(logic [31:0] value);
      add16(value[31:16]);
      add16(value[15:0]);
    endfunction

    function void add_noise(int unsigned count, rng_t rng);
      for (int unsigned i = 0; i < count; i++) add8(rng.next());
    endfunction

    function byte_q_t build(pkt_spec_t spec, rng_t rng);
      int unsigned l4_bytes;
      int unsigned ip_len;
      bytes.delete();
      add16(16'h0200 | 16'(rng.next()));  // locally administered MACs
      add32(rng.next());
      add16(16'h0200 | 16'(rng.next()));
      add32(rng.next());
      for (int unsigned v = 0; v < spec.vlans; v++) begin
        add16(spec.tpid[v]);
        add16(16'(rng.next()));
      end
      add16(spec.ethertype);

      l4_bytes = spec.payload;
      if (spec.l4_header) l4_bytes += (spec.proto == 8'd6) ? 4 * spec.doff : 8;

      if (spec.body == 4) begin
        ip_len = 4 * spec.ihl + l4_bytes;
        if (spec.ip_len >= 0) ip_len = spec.ip_len;
        add8({spec.version, 4'(spec.ihl)});
        add8(rng.next());
        add16(16'(ip_len));
        add16(16'(rng.next()));
        add16({spec.ip_flags, spec.frag});
        add8(8'd64);
        add8(spec.proto);
        add16(16'(rng.next()));
        add32(spec.src[31:0]);
        add32(spec.dst[31:0]);
        if (spec.ihl > 5) add_noise(4 * (spec.ihl - 5), rng);
      end else if (spec.body == 6) begin
        ip_len = l4_bytes + spec.ext_bytes();
        if (spec.ip_len >= 0) ip_len = spec.ip_len;
        add32({spec.version, 28'(rng.next())});
        add16(16'(ip_len));
        add8((spec.ext_type.size() != 0) ? spec.ext_type[0] : spec.proto);
        add8(8'd64);
        add32(spec.src[127:96]);
        add32(spec.src[95:64]);
        add32(spec.src[63:32]);
        add32(spec.src[31:0]);
        add32(spec.dst[127:96]);
        add32(spec.dst[95:64]);
        add32(spec.dst[63:32]);
        add32(spec.dst[31:0]);
        foreach (spec.ext_type[i]) begin
          add8((i + 1 < spec.ext_type.size()) ? spec.ext_type[i+1] : spec.proto);
          add8(spec.ext_units[i]);
          if (spec.ext_type[i] == 8'd44) begin
            add16({spec.ext_offset[i], 2'b00, 1'(rng.next())});
            add32(rng.next());
          end else begin
            add_noise(8 * int'(spec.ext_units[i]) + 6, rng);
          end
        end
      end

      if (spec.l4_header && spec.proto == 8'd6) begin
        add16(spec.sport);
        add16(spec.dport);
        add32(rng.next());
        add32(rng.next());
        add8({4'(spec.doff), 4'h0});
        add8(8'h18);
        add16(16'(rng.next()));
        add16(16'(rng.next()));
        add16(16'h0000);
        if (spec.doff > 5) add_noise(4 * (spec.doff - 5), rng);
      end else if (spec.l4_header) begin
        add16(spec.sport);
        add16(spec.dport);
        add16(16'(8 + spec.payload));
        add16(16'(rng.next()));
      end

      add_noise(spec.payload, rng);
      while (bytes.size() < spec.pad_to) add8(8'hA5 ^ 8'(rng.next()));
      if (spec.cut >= 0) begin
        while (bytes.size() > spec.cut) void'(bytes.pop_back());
      end
      return bytes;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REFERENCE PARSER
  // ---------------------------------------------------------------------------
  // Seq, arrival and the configuration copies are filled in by the caller
  class ref_result_t;
    kt_meta_t meta;
    int unsigned close_beat;  // last beat judged for TKEEP faults
    int unsigned late_faults;  // faulty beats after it
    bit len_sat;
    bit ipv6;
    longint unsigned accept_cycle[$];  // filled by the testbench, one per beat
    kt_full_key_t key;  // full-key parser only
    kt_frame_kind_e kind;
  endclass

  function automatic bit is_tpid(logic [15:0] value);
    return (value == 16'h8100) || (value == 16'h88A8);
  endfunction

  // Walks the delivered bytes from the specification alone. A method of a
  // class, so simulators that inline functions keep one copy of it.
  class ref_parser_t;
    function ref_result_t parse(frame_t frame, bit port_mode, bit key_v6);
      ref_result_t result;
      logic [7:0] b[$];
      int unsigned last, kept, flen;
      int unsigned l3, l4, hdr_end, want, need_end;
      logic [15:0] ethertype;
      bit ipv4, ipv6, has_l4, truncated, bad_header, bad_offset, keep_error;
      bit ip_good, l4_good;
      int ip_payload, l4_payload;
      logic    [ 7:0] proto;
      logic    [ 1:0] port;
      logic    [31:0] len;
      byte_q_t        key;

      result = new();
      result.meta = '0;

      // Bytes as delivered, the length from the last beat's kept lanes
      foreach (frame.data[i]) begin
        for (int j = 0; j < BeatBytes; j++) b.push_back(frame.data[i][8*j+:8]);
      end
      last = frame.data.size() - 1;
      kept = 0;
      while (kept < BeatBytes && frame.keep[last][kept]) kept++;
      flen = BeatBytes * last + kept;

      ipv4 = 0;
      ipv6 = 0;
      has_l4 = 0;
      truncated = 0;
      bad_header = 0;
      bad_offset = 0;
      proto = 0;
      len = 0;
      l3 = 0;
      l4 = 0;
      hdr_end = 0;
      want = 0;
      ip_payload = 0;

      // Ethernet and tags
      if (flen < 14) begin
        truncated = 1;
      end else begin
        l3 = 14;
        ethertype = {b[12], b[13]};
        if (is_tpid(ethertype)) begin
          if (flen < 18) truncated = 1;
          else begin
            l3 = 18;
            ethertype = {b[16], b[17]};
            if (is_tpid(ethertype)) begin
              if (flen < 22) truncated = 1;
              else begin
                l3 = 22;
                ethertype = {b[20], b[21]};
              end
            end
          end
        end
      end

      if (!truncated) begin
        ipv4 = (ethertype == 16'h0800);
        ipv6 = (ethertype == 16'h86DD);
        hdr_end = l3;
      end

      // IP header
      if (ipv4 || ipv6) begin
        if (ipv4 && flen >= l3 + 4) len = {b[l3+2], b[l3+3]};
        if (ipv6 && flen >= l3 + 6) begin
          len = {b[l3+4], b[l3+5]} + 40;
          if (len > 32'hFFFF) begin
            len = 32'hFFFF;
            result.len_sat = 1;
          end
        end
        if (flen < l3 + 1) begin
          truncated = 1;
        end else if (ipv4) begin
          // A header failing its check is taken at its nominal length
          if (b[l3][7:4] != 4 || b[l3][3:0] < 5) begin
            bad_header = 1;
            hdr_end = l3 + ((b[l3][3:0] < 5) ? 20 : 4 * b[l3][3:0]);
          end else if (flen < l3 + 20) begin
            truncated = 1;
          end else begin
            proto = b[l3+9];
            l4 = l3 + 4 * b[l3][3:0];
            ip_payload = int'({b[l3+2], b[l3+3]}) - 4 * int'(b[l3][3:0]);
            has_l4 = ({b[l3+6][4:0], b[l3+7]} == 0) && (proto == 6 || proto == 17);
            hdr_end = l4;
          end
        end else begin
          if (b[l3][7:4] != 6) begin
            bad_header = 1;
            hdr_end = l3 + 40;
          end else if (flen < l3 + 40) begin
            truncated = 1;
          end else begin
            proto = b[l3+6];
            l4 = l3 + 40;
            ip_payload = int'({b[l3+4], b[l3+5]});
            has_l4 = (proto == 6 || proto == 17);
            hdr_end = l4;
          end
        end
      end

      // TCP or UDP header
      if (has_l4 && !truncated) begin
        int unsigned l4_header;
        l4_header = 0;
        if (proto == 17) begin
          l4_header = 8;
        end else if (flen < l4 + 13) begin
          truncated = 1;
        end else if (b[l4+12][7:4] < 5) begin
          bad_offset = 1;
          hdr_end = l4 + 20;
        end else begin
          l4_header = 4 * b[l4+12][7:4];
        end
        if (!truncated && !bad_offset) begin
          hdr_end = l4 + l4_header;
          l4_payload = ip_payload - int'(l4_header);
          if (l4_payload < 0) want = 0;
          else if (l4_payload > 32) want = 32;
          else want = l4_payload;
        end
      end

      if (flen < hdr_end) truncated = 1;
      ip_good  = (ipv4 || ipv6) && !bad_header && l4 != 0 && flen >= l4;
      l4_good  = has_l4 && !bad_offset && !truncated;
      need_end = hdr_end + want;
      if (truncated || need_end == 0) result.close_beat = last;
      else
        result.close_beat = ((need_end - 1) / BeatBytes < last) ? (need_end - 1) / BeatBytes : last;

      // TKEEP faults up to the close beat are parse errors, later ones are counted
      keep_error = 0;
      result.late_faults = 0;
      foreach (frame.keep[i]) begin
        bit fault;
        if (i == last) begin
          fault = 0;
          for (int j = 0; j < BeatBytes; j++) begin
            if (frame.keep[i][j] != (j < kept)) fault = 1;
          end
          if (kept == 0) fault = 1;
        end else begin
          fault = (frame.keep[i] != '1);
        end
        if (fault && i <= result.close_beat) keep_error = 1;
        if (fault && i > result.close_beat) result.late_faults++;
      end

      result.meta.parse_err = truncated || bad_header || bad_offset || keep_error;
      result.ipv6 = ipv6;
      port = port_mode ? frame.user[0] : 2'd0;
      result.meta.port = port;
      result.meta.len = len[15:0];
      result.meta.keyed = (ipv4 || ipv6) && !result.meta.parse_err && (ipv6 == key_v6);
      result.meta.no_l4 = result.meta.keyed && !has_l4;
      result.meta.proto = ip_good ? proto : 8'd0;
      if (l4_good) begin
        result.meta.sport = {b[l4], b[l4+1]};
        result.meta.dport = {b[l4+2], b[l4+3]};
      end
      if (l4_good && !result.meta.parse_err) begin
        result.meta.pay_bytes = (flen - hdr_end < want) ? flen - hdr_end : want;
        for (int i = 0; i < result.meta.pay_bytes; i++) begin
          result.meta.payload[KT_WIN_W-1-8*i-:8] = b[hdr_end+i];
        end
      end

      // Key and hashes
      if (result.meta.keyed) begin
        key.push_back({6'd0, port});
        key.push_back(result.meta.proto);
        for (int i = 0; i < 32; i++) key.push_back(8'h00);
        if (ipv6) begin
          for (int i = 0; i < 16; i++) begin
            key[2+i]  = b[l3+8+i];
            key[18+i] = b[l3+24+i];
          end
        end else begin
          for (int i = 0; i < 4; i++) begin
            key[14+i] = b[l3+12+i];
            key[30+i] = b[l3+16+i];
          end
        end
        key.push_back(result.meta.sport[15:8]);
        key.push_back(result.meta.sport[7:0]);
        key.push_back(result.meta.dport[15:8]);
        key.push_back(result.meta.dport[7:0]);
        result.meta.set = KT_SET_W'(crc_reflected(key, PolyIeee));
        result.meta.tag = KT_TAG_W'(crc_reflected(key, PolyCastagnoli));
      end
      return result;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REFERENCE FULL KEY
  // ---------------------------------------------------------------------------
  // The ACL's key, taken from the delivered bytes by the rules alone. The key
  // is decided on the beats up to the one that holds the last byte it reads.
  class ref_key_parser_t;
    function ref_result_t parse(frame_t frame, bit port_mode);
      ref_result_t result;
      logic [7:0] b[$];
      int unsigned last, kept, flen, need, l3;
      logic [15:0] ethertype;
      bit unparsed, ip4, ip6, fault_seen;
      kt_l4_state_e l4;
      logic [7:0] proto;
      logic [15:0] sport, dport;
      logic [127:0] saddr, daddr;

      result = new();
      result.meta = '0;
      foreach (frame.data[i]) begin
        for (int j = 0; j < BeatBytes; j++) b.push_back(frame.data[i][8*j+:8]);
      end
      last = frame.data.size() - 1;
      kept = 0;
      while (kept < BeatBytes && frame.keep[last][kept]) kept++;
      flen = BeatBytes * last + kept;

      unparsed = 0;
      ip4 = 0;
      ip6 = 0;
      l4 = KT_L4_PRESENT;
      proto = 0;
      sport = 0;
      dport = 0;
      saddr = 0;
      daddr = 0;

      // Ethernet and at most two tags
      l3 = 14;
      ethertype = {b[12], b[13]};
      if (is_tpid(ethertype)) begin
        l3 = 18;
        ethertype = {b[16], b[17]};
        if (is_tpid(ethertype)) begin
          l3 = 22;
          ethertype = {b[20], b[21]};
          if (is_tpid(ethertype)) unparsed = 1;
        end
      end
      need = l3;
      if (flen < l3) unparsed = 1;
      ip4 = !unparsed && (ethertype == 16'h0800);
      ip6 = !unparsed && (ethertype == 16'h86DD);

      if (ip4) begin
        int unsigned ihl, l4_at;
        need = l3 + 20;
        ihl = b[l3][3:0];
        if (b[l3][7:4] != 4 || ihl < 5) begin
          unparsed = 1;
          need = l3 + 1;
        end else if (flen < l3 + 20) begin
          unparsed = 1;
        end else begin
          proto = b[l3+9];
          for (int i = 0; i < 4; i++) begin
            saddr[31-8*i-:8] = b[l3+12+i];
            daddr[31-8*i-:8] = b[l3+16+i];
          end
          if ({b[l3+6][4:0], b[l3+7]} != 0 || (proto != 6 && proto != 17)) begin
            l4 = KT_L4_ABSENT;
          end else begin
            l4_at = l3 + 4 * ihl;
            need  = l4_at + 4;
            if (flen < l4_at + 4) l4 = KT_L4_UNKNOWN;
            else begin
              sport = {b[l4_at], b[l4_at+1]};
              dport = {b[l4_at+2], b[l4_at+3]};
            end
          end
        end
      end else if (ip6) begin
        need = l3 + 40;
        if (b[l3][7:4] != 6) begin
          unparsed = 1;
          need = l3 + 1;
        end else if (flen < l3 + 40) begin
          unparsed = 1;
        end else begin
          int unsigned offset, at, length;
          logic [7:0] next;
          for (int i = 0; i < 16; i++) begin
            saddr[127-8*i-:8] = b[l3+8+i];
            daddr[127-8*i-:8] = b[l3+24+i];
          end
          next = b[l3+6];
          proto = next;
          offset = 0;  // extension bytes walked
          forever begin
            at = l3 + 40 + offset;
            if (next == 0 || next == 43 || next == 44 || next == 60) begin
              if (offset >= 56) begin
                l4 = KT_L4_UNKNOWN;
                break;
              end
              length = (next == 44) ? 8 : 8 * (int'(b[at+1]) + 1);
              need = at + ((next == 44) ? 4 : 2);
              if (flen < need) begin
                l4 = KT_L4_UNKNOWN;
                break;
              end
              proto = b[at];
              if (next == 44 && {b[at+2], b[at+3][7:3]} != 0) begin
                l4 = KT_L4_ABSENT;
                break;
              end
              if (offset + length > 56) begin
                l4 = KT_L4_UNKNOWN;
                break;
              end
              offset += length;
              next = proto;
            end else if (next == 6 || next == 17) begin
              need = at + 4;
              if (flen < need) l4 = KT_L4_UNKNOWN;
              else begin
                sport = {b[at], b[at+1]};
                dport = {b[at+2], b[at+3]};
              end
              break;
            end else begin
              l4 = KT_L4_ABSENT;
              break;
            end
          end
        end
      end

      // Close beat, and TKEEP faults up to it
      result.close_beat = (need - 1) / BeatBytes;
      if (result.close_beat > last) result.close_beat = last;
      fault_seen = 0;
      result.late_faults = 0;
      foreach (frame.keep[i]) begin
        bit fault;
        if (i == last) begin
          fault = (kept == 0);
          for (int j = 0; j < BeatBytes; j++) begin
            if (frame.keep[i][j] != (j < kept)) fault = 1;
          end
        end else begin
          fault = (frame.keep[i] != '1);
        end
        if (fault && i <= result.close_beat) fault_seen = 1;
        if (fault && i > result.close_beat) result.late_faults++;
      end

      result.key = '0;
      result.key.port = port_mode ? frame.user[0] : 2'd0;
      if (fault_seen || unparsed) result.kind = KT_FRAME_UNPARSED;
      else if (!ip4 && !ip6) result.kind = KT_FRAME_NON_IP;
      else result.kind = KT_FRAME_IP;
      if (result.kind == KT_FRAME_IP) begin
        result.key.l4_state = l4;
        result.key.ipv6 = ip6;
        result.key.proto = proto;
        if (l4 == KT_L4_PRESENT) begin
          result.key.sport = sport;
          result.key.dport = dport;
        end
        result.key.saddr = saddr;
        result.key.daddr = daddr;
      end
      result.ipv6 = ip6;
      result.meta.port = result.key.port;
      return result;
    endfunction
  endclass

endpackage
