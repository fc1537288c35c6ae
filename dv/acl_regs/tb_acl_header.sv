// The ACL's software header against the register map of the RTL package.

module tb_acl_header;
  import kt_pkg::*;
  import kt_acl_pkg::*;

  import "DPI-C" function int ka_header_offset(input int which);
  import "DPI-C" function int ka_header_value(input int which);
  import "DPI-C" function int ka_header_counter(input int n);
  import "DPI-C" function int ka_header_counter_index(input int which);

  int errors = 0;

  function automatic void same(input string name, input int header, input int rtl);
    if (header != rtl) begin
      $display("ERROR %s: header 0x%0h, RTL 0x%0h", name, header, rtl);
      errors++;
    end
  endfunction

  initial begin
    logic [11:0] offsets[19];
    ka_counter_e counters[9];
    ka_quota_t quota;

    // OFFSETS
    offsets = '{
        KA_REG_ID,
        KA_REG_CTRL,
        KA_REG_STATUS,
        KA_REG_COMMIT,
        KA_REG_QUOTA,
        KA_REG_MISS_ACTION,
        KA_REG_NON_IP_ACTION,
        KA_REG_UNPARSED_ACTION,
        KA_REG_ROOT0_LO,
        KA_REG_ROOT0_HI,
        KA_REG_ROOT1_LO,
        KA_REG_ROOT1_HI,
        KA_REG_NODE_INDEX,
        KA_REG_NODE_LO,
        KA_REG_NODE_HI,
        KA_REG_RULE_SLOT,
        KA_REG_RULE_WORD,
        KA_REG_COUNTER,
        KA_REG_COUNTER + 12'(8 * KA_COUNTERS)
    };
    foreach (offsets[i]) same($sformatf("offset %0d", i), ka_header_offset(i), int'(offsets[i]));

    // COUNTERS
    counters = '{
        KA_CNT_VERDICTS,
        KA_CNT_HITS,
        KA_CNT_MISSES,
        KA_CNT_NON_IP,
        KA_CNT_UNPARSED,
        KA_CNT_NODE_ERRORS,
        KA_CNT_IN_STALLS,
        KA_CNT_FORCED_SLOTS,
        KA_CNT_COMMITS
    };
    foreach (counters[i]) begin
      same(counters[i].name(), ka_header_counter_index(i), int'(counters[i]));
      same({counters[i].name(), " offset"}, ka_header_counter(int'(counters[i])),
           int'(KA_REG_COUNTER) + 8 * int'(counters[i]));
    end

    // VALUES AND FIELDS
    quota = '0;
    quota.q1 = '1;
    same("ID", ka_header_value(0), int'(KA_ID_VALUE));
    same("rule words", ka_header_value(1), KA_RULE_WORDS);
    same("counters", ka_header_value(2), KA_COUNTERS);
    same("OLD_LIVE", ka_header_value(3), 1 << KA_STATUS_OLD_LIVE);
    same("PROGRAMMED", ka_header_value(4), 1 << KA_STATUS_PROGRAMMED);
    same("NODE_PENDING", ka_header_value(5), 1 << KA_STATUS_NODE_PENDING);
    same("RULE_PENDING", ka_header_value(6), 1 << KA_STATUS_RULE_PENDING);
    same("GENERATION", ka_header_value(7), KA_STATUS_GEN_LSB);
    same("LEVEL", ka_header_value(8), KA_INDEX_LEVEL_LSB);
    same("levels", ka_header_value(9), KA_LEVELS);
    same("nodes", ka_header_value(10), KA_NODES);
    same("slots", ka_header_value(11), KA_SLOTS);
    same("q1", ka_header_value(12), $countones(quota) == KA_QUOTA_W ? KA_QUOTA_W : -1);
    same("rule bits", ka_header_value(13), $bits(ka_rule_t));
    same("PORT_MODE", ka_header_value(14), 1);

    if (errors != 0) $fatal(1, "ACL header differs from the RTL map in %0d places", errors);
    $display("acl_header: header and RTL map agree");
    $finish;
  end

endmodule
