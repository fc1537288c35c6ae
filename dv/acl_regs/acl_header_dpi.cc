#include "kt_acl_regs.h"

// Register offsets and fields of the software header, by number for the bench
extern "C" int ka_header_offset(int which)
{
  switch (which) {
    case 0: return KA_REG_ID;
    case 1: return KA_REG_CTRL;
    case 2: return KA_REG_STATUS;
    case 3: return KA_REG_COMMIT;
    case 4: return KA_REG_QUOTA;
    case 5: return KA_REG_MISS_ACTION;
    case 6: return KA_REG_NON_IP_ACTION;
    case 7: return KA_REG_UNPARSED_ACTION;
    case 8: return KA_REG_ROOT_LO(0);
    case 9: return KA_REG_ROOT_HI(0);
    case 10: return KA_REG_ROOT_LO(1);
    case 11: return KA_REG_ROOT_HI(1);
    case 12: return KA_REG_NODE_INDEX;
    case 13: return KA_REG_NODE_LO;
    case 14: return KA_REG_NODE_HI;
    case 15: return KA_REG_RULE_SLOT;
    case 16: return KA_REG_RULE_WORD(0);
    case 17: return KA_REG_COUNTER_LO(0);
    case 18: return KA_MAP_END;
    default: return -1;
  }
}

extern "C" int ka_header_value(int which)
{
  switch (which) {
    case 0: return (int)KA_ID_VALUE;
    case 1: return KA_RULE_WORDS;
    case 2: return KA_COUNTERS;
    case 3: return KA_STATUS_OLD_LIVE;
    case 4: return KA_STATUS_PROGRAMMED;
    case 5: return KA_STATUS_NODE_PENDING;
    case 6: return KA_STATUS_RULE_PENDING;
    case 7: return KA_STATUS_GENERATION_SHIFT;
    case 8: return KA_NODE_INDEX_LEVEL_SHIFT;
    case 9: return KA_LEVELS;
    case 10: return KA_NODES;
    case 11: return KA_SLOTS;
    case 12: return KA_QUOTA_Q1_SHIFT;
    case 13: return KA_RULE_BITS;
    case 14: return KA_CTRL_PORT_MODE_MASK;
    default: return -1;
  }
}

extern "C" int ka_header_counter(int n) { return KA_REG_COUNTER_LO((unsigned)n); }

extern "C" int ka_header_counter_index(int which)
{
  static const int index[] = {KA_CNT_VERDICTS, KA_CNT_HITS,         KA_CNT_MISSES,
                              KA_CNT_NON_IP,   KA_CNT_UNPARSED,     KA_CNT_NODE_ERRORS,
                              KA_CNT_IN_STALLS, KA_CNT_FORCED_SLOTS, KA_CNT_COMMITS};
  return (which >= 0 && which < 9) ? index[which] : -1;
}
