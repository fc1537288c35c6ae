// Reference record of a frame for the policer's join testbench.
package kt_pol_join_ref_pkg;
  import kt_pkg::*;
  import kt_pol_pkg::*;
  import kt_parser_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // EXPECTED RECORD
  // ---------------------------------------------------------------------------
  class rec_ref_t;
    kp_rec_t         rec;
    string           name;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    bit              closed;  // last beat accepted
  endclass

  // ---------------------------------------------------------------------------
  // FRAME LENGTH
  // ---------------------------------------------------------------------------
  // 32 bytes per beat before the last, then the last beat's kept lanes below
  // its first dropped lane, saturated at the length field's maximum
  function automatic void frame_length(frame_t frame, output logic [KP_LEN_W-1:0] len,
                                       output logic len_sat);
    longint unsigned bytes;
    int unsigned     last;
    int unsigned     kept;
    last = frame.keep.size() - 1;
    kept = 0;
    while (kept < BeatBytes && frame.keep[last][kept]) kept++;
    bytes   = longint'(BeatBytes) * last + kept;
    len_sat = (bytes > KP_LEN_MAX);
    len     = len_sat ? KP_LEN_W'(KP_LEN_MAX) : KP_LEN_W'(bytes);
  endfunction

  // ---------------------------------------------------------------------------
  // KEY
  // ---------------------------------------------------------------------------
  // The 38-byte key of a keyed frame. Protocol, ports and the ingress port
  // come from the parser reference, which applies the rules on when they are
  // reported. The addresses are read here from the frame.
  function automatic byte_q_t frame_key(frame_t frame, ref_result_t parsed);
    byte_q_t           key;
    logic        [7:0] bytes[$];
    int unsigned       l3;
    foreach (frame.data[i]) begin
      for (int j = 0; j < BeatBytes; j++) bytes.push_back(frame.data[i][8*j+:8]);
    end
    l3 = 14;
    if (is_tpid({bytes[12], bytes[13]})) begin
      l3 = 18;
      if (is_tpid({bytes[16], bytes[17]})) l3 = 22;
    end

    key.push_back({6'd0, parsed.meta.port});
    key.push_back(parsed.meta.proto);
    for (int i = 0; i < 32; i++) key.push_back(8'h00);
    if (parsed.ipv6) begin
      for (int i = 0; i < 16; i++) begin
        key[2+i]  = bytes[l3+8+i];
        key[18+i] = bytes[l3+24+i];
      end
    end else begin
      for (int i = 0; i < 4; i++) begin
        key[14+i] = bytes[l3+12+i];
        key[30+i] = bytes[l3+16+i];
      end
    end
    key.push_back(parsed.meta.sport[15:8]);
    key.push_back(parsed.meta.sport[7:0]);
    key.push_back(parsed.meta.dport[15:8]);
    key.push_back(parsed.meta.dport[7:0]);
    return key;
  endfunction

  // Record of a frame whose first beat is accepted with this mode and time
  function automatic rec_ref_t expect_record(frame_t frame, ref_parser_t parser, kp_cfg_t cfg,
                                             logic [KT_TIME_NS_W-1:0] time_ns,
                                             output string problem);
    rec_ref_t    expected;
    ref_result_t parsed;
    byte_q_t     key;
    logic [31:0] crc_set, crc_tag;

    problem = "";
    expected = new();
    expected.name = frame.name;
    expected.rec = '0;
    parsed = parser.parse(frame, cfg.port_mode, cfg.key_v6);
    expected.rec.keyed = parsed.meta.keyed;
    if (parsed.meta.keyed) begin
      key = frame_key(frame, parsed);
      crc_set = crc_reflected(key, PolyIeee);
      crc_tag = crc_reflected(key, PolyCastagnoli);
      expected.rec.set[0] = crc_set[10:0];
      expected.rec.set[1] = crc_set[21:11];
      expected.rec.tag = KP_TAG_W'(crc_tag);
      // The parser reference hashes its own copy of the key
      if (KT_SET_W'(crc_set) != parsed.meta.set || KT_TAG_W'(crc_tag) != parsed.meta.tag) begin
        problem = "key differs from the parser reference's";
      end
    end
    frame_length(frame, expected.rec.len, expected.rec.len_sat);
    expected.rec.now = {time_ns[KP_TAT_INT_W-1:0], KP_FRAC_W'(0)};
    return expected;
  endfunction

endpackage
