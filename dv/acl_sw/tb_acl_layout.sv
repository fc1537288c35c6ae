// Field positions of the ACL's package types against the specification's tables.

module tb_acl_layout;
  import kt_pkg::*;
  import kt_acl_pkg::*;

  localparam int unsigned WideW = 512;

  int errors = 0;

  // A field of all ones must land exactly on the bits the tables give
  function automatic void expect_field(logic [WideW-1:0] packed_value, int lsb, int width,
                                       string name);
    logic [WideW-1:0] expected;
    expected = '0;
    for (int i = 0; i < width; i++) expected[lsb+i] = 1'b1;
    if (packed_value !== expected) begin
      $display("ERROR %s is not at bits %0d +: %0d", name, lsb, width);
      errors++;
    end
  endfunction

  initial begin
    ka_rule_t rule;
    ka_node_t node;
    ka_avd_t verdict;
    kt_full_key_t key;

    // WIDTHS
    if ($bits(ka_rule_t) != 429 || $bits(ka_node_t) != 39 || $bits(ka_avd_t) != 64 ||
        $bits(kt_full_key_t) != 304) begin
      $display("ERROR type widths %0d %0d %0d %0d", $bits(ka_rule_t), $bits(ka_node_t),
               $bits(ka_avd_t), $bits(kt_full_key_t));
      errors++;
    end

    // RULE ROW
    rule = '0;
    rule.saddr = '1;
    expect_field(WideW'(rule), 0, 128, "SADDR");
    rule = '0;
    rule.daddr = '1;
    expect_field(WideW'(rule), 128, 128, "DADDR");
    rule = '0;
    rule.slen = '1;
    expect_field(WideW'(rule), 256, 8, "SLEN");
    rule = '0;
    rule.dlen = '1;
    expect_field(WideW'(rule), 264, 8, "DLEN");
    rule = '0;
    rule.sport_lo = '1;
    expect_field(WideW'(rule), 272, 16, "SPORT_LO");
    rule = '0;
    rule.sport_hi = '1;
    expect_field(WideW'(rule), 288, 16, "SPORT_HI");
    rule = '0;
    rule.dport_lo = '1;
    expect_field(WideW'(rule), 304, 16, "DPORT_LO");
    rule = '0;
    rule.dport_hi = '1;
    expect_field(WideW'(rule), 320, 16, "DPORT_HI");
    rule = '0;
    rule.proto = '1;
    expect_field(WideW'(rule), 336, 8, "PROTO");
    rule = '0;
    rule.proto_any = 1'b1;
    expect_field(WideW'(rule), 344, 1, "PROTO_ANY");
    rule = '0;
    rule.port_mask = '1;
    expect_field(WideW'(rule), 345, 4, "PORT_MASK");
    rule = '0;
    rule.l4_states = '1;
    expect_field(WideW'(rule), 349, 3, "L4_STATES");
    rule = '0;
    rule.versions = '1;
    expect_field(WideW'(rule), 352, 2, "VERSIONS");
    rule = '0;
    rule.rule_priority = '1;
    expect_field(WideW'(rule), 354, 16, "PRIORITY");
    rule = '0;
    rule.rule_id = '1;
    expect_field(WideW'(rule), 370, 16, "RULE_ID");
    rule = '0;
    rule.action = '1;
    expect_field(WideW'(rule), 386, 8, "ACTION");

    // NODE ROW
    node = '0;
    node.is_leaf = 1'b1;
    expect_field(WideW'(node), 38, 1, "LEAF");
    node = '0;
    node.body.inner.base = '1;
    expect_field(WideW'(node), 0, 11, "BASE");
    node = '0;
    node.body.inner.width = '1;
    expect_field(WideW'(node), 12, 4, "WIDTH");
    node = '0;
    node.body.inner.shift = '1;
    expect_field(WideW'(node), 16, 4, "SHIFT");
    node = '0;
    node.body.inner.chunk = '1;
    expect_field(WideW'(node), 20, 5, "CHUNK");
    for (int slot = 0; slot < 3; slot++) begin
      node = '0;
      node.body.leaf.slots[slot] = '1;
      expect_field(WideW'(node), 11 * slot, 11, $sformatf("SLOT%0d", slot));
    end
    node = '0;
    node.body.leaf.count = '1;
    expect_field(WideW'(node), 33, 2, "COUNT");
    if (WideW'(KA_EMPTY_LEAF) != WideW'(64'h40_0000_0000)) begin
      $display("ERROR empty leaf");
      errors++;
    end

    // VERDICT
    verdict = '0;
    verdict.rule_id = '1;
    expect_field(WideW'(verdict), 0, 16, "rule ID");
    verdict = '0;
    verdict.action = '1;
    expect_field(WideW'(verdict), 16, 8, "action");
    verdict = '0;
    verdict.generation = '1;
    expect_field(WideW'(verdict), 24, 8, "generation");
    verdict = '0;
    verdict.hit = 1'b1;
    expect_field(WideW'(verdict), 32, 1, "hit");
    verdict = '0;
    verdict.non_ip = 1'b1;
    expect_field(WideW'(verdict), 33, 1, "NON_IP");
    verdict = '0;
    verdict.unparsed = 1'b1;
    expect_field(WideW'(verdict), 34, 1, "UNPARSED");
    verdict = '0;
    verdict.unprogrammed = 1'b1;
    expect_field(WideW'(verdict), 35, 1, "UNPROGRAMMED");
    verdict = '0;
    verdict.error = 1'b1;
    expect_field(WideW'(verdict), 36, 1, "error");
    verdict = '0;
    verdict.l4_state = kt_l4_state_e'(2'b11);
    expect_field(WideW'(verdict), 37, 2, "L4 state");
    verdict = '0;
    verdict.ipv6 = 1'b1;
    expect_field(WideW'(verdict), 39, 1, "version");
    verdict = '0;
    verdict.port = '1;
    expect_field(WideW'(verdict), 40, 2, "port");

    // KEY CHUNKS
    key = '0;
    key.l4_state = kt_l4_state_e'(2'b11);
    expect_field(WideW'(key), 16 * 18 + 11, 2, "chunk 0 L4 state");
    key = '0;
    key.ipv6 = 1'b1;
    expect_field(WideW'(key), 16 * 18 + 10, 1, "chunk 0 version");
    key = '0;
    key.port = '1;
    expect_field(WideW'(key), 16 * 18 + 8, 2, "chunk 0 port");
    key = '0;
    key.proto = '1;
    expect_field(WideW'(key), 16 * 18, 8, "chunk 0 protocol");
    key = '0;
    key.sport = '1;
    expect_field(WideW'(key), 16 * 17, 16, "chunk 1");
    key = '0;
    key.dport = '1;
    expect_field(WideW'(key), 16 * 16, 16, "chunk 2");
    key = '0;
    key.saddr[127:112] = '1;
    expect_field(WideW'(key), 16 * 15, 16, "chunk 3");
    key = '0;
    key.daddr[31:0] = '1;
    expect_field(WideW'(key), 0, 32, "chunks 17 and 18");

    if (errors == 0) $display("acl layout: all fields in place");
    else $fatal(1, "acl layout: %0d errors", errors);
    $finish;
  end

endmodule
