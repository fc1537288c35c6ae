#ifndef KT_ACL_REGS_H
#define KT_ACL_REGS_H

#include <stdint.h>

/* Field access for the SHIFT and MASK pairs below (MASK is in place) */
#define KA_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define KA_FIELD_SET(field, x) (((x) << field##_SHIFT) & field##_MASK)

/* REGISTER OFFSETS */
#define KA_REG_ID              0x000u
#define KA_REG_CTRL            0x004u
#define KA_REG_STATUS          0x008u
#define KA_REG_COMMIT          0x00Cu
#define KA_REG_QUOTA           0x010u
#define KA_REG_MISS_ACTION     0x014u
#define KA_REG_NON_IP_ACTION   0x018u
#define KA_REG_UNPARSED_ACTION 0x01Cu
#define KA_REG_ROOT_LO(t)      (0x020u + 8u * (t)) /* t = 0 or 1 */
#define KA_REG_ROOT_HI(t)      (0x024u + 8u * (t)) /* checks and completes the root */
#define KA_REG_NODE_INDEX      0x040u
#define KA_REG_NODE_LO         0x044u
#define KA_REG_NODE_HI         0x048u /* last word of a node row */
#define KA_REG_RULE_SLOT       0x060u
#define KA_REG_RULE_WORD(w)    (0x080u + 4u * (w)) /* w = 0 to 13, 13 last */
#define KA_RULE_WORDS          14u
#define KA_MAP_END             0x148u

/* Counters, 64 bits, through one shared latch: read low word first, write high word first */
#define KA_REG_COUNTER_LO(n) (0x100u + 8u * (n))
#define KA_REG_COUNTER_HI(n) (0x104u + 8u * (n))
#define KA_CNT_VERDICTS      0u
#define KA_CNT_HITS          1u
#define KA_CNT_MISSES        2u
#define KA_CNT_NON_IP        3u
#define KA_CNT_UNPARSED      4u
#define KA_CNT_NODE_ERRORS   5u
#define KA_CNT_IN_STALLS     6u
#define KA_CNT_FORCED_SLOTS  7u
#define KA_CNT_COMMITS       8u
#define KA_COUNTERS          9u

/* RESET VALUES */
#define KA_ID_VALUE         0x4B410102u
#define KA_CTRL_RESET       0x00000000u
#define KA_STATUS_RESET     0x00000000u
#define KA_QUOTA_RESET      0x00000000u
#define KA_ACTION_RESET     0x00000000u
#define KA_ROOT_LO_RESET    0x00000000u
#define KA_ROOT_HI_RESET    0x00000040u /* empty leaf */
#define KA_NODE_INDEX_RESET 0x00010000u /* level 1, index 0 */

/* ID */
#define KA_ID_BLOCK_SHIFT 16u
#define KA_ID_BLOCK_MASK  0xFFFF0000u
#define KA_ID_MAJOR_SHIFT 8u
#define KA_ID_MAJOR_MASK  0x0000FF00u
#define KA_ID_MINOR_SHIFT 0u
#define KA_ID_MINOR_MASK  0x000000FFu

/* CTRL, applied to frames whose first beat follows the write */
#define KA_CTRL_PORT_MODE_SHIFT 0u
#define KA_CTRL_PORT_MODE_MASK  0x00000001u

/* STATUS */
#define KA_STATUS_OLD_LIVE       0x00000001u
#define KA_STATUS_PROGRAMMED     0x00000002u
#define KA_STATUS_NODE_PENDING   0x00000004u
#define KA_STATUS_RULE_PENDING   0x00000008u
#define KA_STATUS_GENERATION_SHIFT 8u
#define KA_STATUS_GENERATION_MASK  0x0000FF00u

/* COMMIT */
#define KA_COMMIT_GO 0x00000001u

/* QUOTA, q0 + q1 at most 3 */
#define KA_QUOTA_Q0_SHIFT 0u
#define KA_QUOTA_Q0_MASK  0x00000003u
#define KA_QUOTA_Q1_SHIFT 2u
#define KA_QUOTA_Q1_MASK  0x0000000Cu
#define KA_QUOTA_SUM_MAX  3u

#define KA_QUOTA_WORD(q0, q1) \
  (KA_FIELD_SET(KA_QUOTA_Q0, (uint32_t)(q0)) | KA_FIELD_SET(KA_QUOTA_Q1, (uint32_t)(q1)))

/* ACTIONS */
#define KA_ACTION_SHIFT 0u
#define KA_ACTION_MASK  0x000000FFu

/* NODE_INDEX */
#define KA_NODE_INDEX_INDEX_SHIFT 0u
#define KA_NODE_INDEX_INDEX_MASK  0x0000FFFFu
#define KA_NODE_INDEX_LEVEL_SHIFT 16u
#define KA_NODE_INDEX_LEVEL_MASK  0x00070000u
#define KA_LEVELS                 7u
#define KA_NODES                  2048u

#define KA_NODE_INDEX_WORD(level, index) \
  (KA_FIELD_SET(KA_NODE_INDEX_LEVEL, (uint32_t)(level)) | KA_FIELD_SET(KA_NODE_INDEX_INDEX, (uint32_t)(index)))

/* RULE_SLOT */
#define KA_RULE_SLOT_SHIFT 0u
#define KA_RULE_SLOT_MASK  0x0000FFFFu
#define KA_SLOTS           2048u

/* NODE ROW, 39 bits, written as bits 31:0 then bits 38:32 */
#define KA_NODE_LEAF_BIT   38u
#define KA_NODE_BASE_LSB   0u
#define KA_NODE_WIDTH_LSB  12u
#define KA_NODE_SHIFT_LSB  16u
#define KA_NODE_CHUNK_LSB  20u
#define KA_NODE_SLOT_LSB(i) (11u * (i))
#define KA_NODE_COUNT_LSB  33u
#define KA_CHUNKS          19u
#define KA_CHUNK_BITS      16u
#define KA_WIDTH_MAX       11u
#define KA_LEAF_SLOTS      3u

#define KA_NODE_LO(row) ((uint32_t)((row) & 0xFFFFFFFFu))
#define KA_NODE_HI(row) ((uint32_t)(((row) >> 32) & 0x7Fu))

static inline uint64_t ka_node_inner(uint32_t chunk, uint32_t shift, uint32_t width, uint32_t base)
{
  return ((uint64_t)(chunk & 0x1Fu) << KA_NODE_CHUNK_LSB) | ((uint64_t)(shift & 0xFu) << KA_NODE_SHIFT_LSB)
         | ((uint64_t)(width & 0xFu) << KA_NODE_WIDTH_LSB) | ((uint64_t)(base & 0x7FFu) << KA_NODE_BASE_LSB);
}

static inline uint64_t ka_node_leaf(uint32_t count, uint32_t slot0, uint32_t slot1, uint32_t slot2)
{
  return (1ull << KA_NODE_LEAF_BIT) | ((uint64_t)(count & 3u) << KA_NODE_COUNT_LSB)
         | ((uint64_t)(slot2 & 0x7FFu) << KA_NODE_SLOT_LSB(2)) | ((uint64_t)(slot1 & 0x7FFu) << KA_NODE_SLOT_LSB(1))
         | ((uint64_t)(slot0 & 0x7FFu) << KA_NODE_SLOT_LSB(0));
}

/* Whether a NODE_HI (level 1 to 7) or ROOT_HI (level 0) write of the row is accepted */
static inline int ka_node_accepted(uint64_t row, uint32_t level)
{
  uint32_t chunk = (uint32_t)(row >> KA_NODE_CHUNK_LSB) & 0x1Fu;
  uint32_t shift = (uint32_t)(row >> KA_NODE_SHIFT_LSB) & 0xFu;
  uint32_t width = (uint32_t)(row >> KA_NODE_WIDTH_LSB) & 0xFu;
  uint32_t base = (uint32_t)(row >> KA_NODE_BASE_LSB) & 0x7FFu;
  if ((row >> KA_NODE_LEAF_BIT) & 1u) return 1;
  return level < KA_LEVELS && chunk < KA_CHUNKS && width >= 1u && width <= KA_WIDTH_MAX
         && shift + width <= KA_CHUNK_BITS && (base & ((1u << width) - 1u)) == 0u;
}

/* RULE ROW, 429 bits in eleven 39-bit columns, written as 14 words */
#define KA_RULE_BITS          429u
#define KA_RULE_SADDR_LSB     0u
#define KA_RULE_DADDR_LSB     128u
#define KA_RULE_SLEN_LSB      256u
#define KA_RULE_DLEN_LSB      264u
#define KA_RULE_SPORT_LO_LSB  272u
#define KA_RULE_SPORT_HI_LSB  288u
#define KA_RULE_DPORT_LO_LSB  304u
#define KA_RULE_DPORT_HI_LSB  320u
#define KA_RULE_PROTO_LSB     336u
#define KA_RULE_PROTO_ANY_LSB 344u
#define KA_RULE_PORT_MASK_LSB 345u
#define KA_RULE_L4_STATES_LSB 349u
#define KA_RULE_VERSIONS_LSB  352u
#define KA_RULE_PRIORITY_LSB  354u
#define KA_RULE_RULE_ID_LSB   370u
#define KA_RULE_ACTION_LSB    386u
#define KA_PREFIX_LEN_MAX     128u

#define KA_VERSION_IPV4 1u
#define KA_VERSION_IPV6 2u
#define KA_L4_PRESENT   0u
#define KA_L4_ABSENT    1u
#define KA_L4_UNKNOWN   2u

/* Place the low `width` bits of value (width at most 32) at row bit lsb */
static inline void ka_row_put(uint32_t words[KA_RULE_WORDS], uint32_t lsb, uint32_t width, uint32_t value)
{
  uint64_t field = (uint64_t)value & ((1ull << width) - 1u);
  uint64_t mask = ((1ull << width) - 1u) << (lsb % 32u);
  uint64_t pair = (uint64_t)words[lsb / 32u];
  if (lsb / 32u + 1u < KA_RULE_WORDS) pair |= (uint64_t)words[lsb / 32u + 1u] << 32;
  pair = (pair & ~mask) | (field << (lsb % 32u));
  words[lsb / 32u] = (uint32_t)pair;
  if (lsb / 32u + 1u < KA_RULE_WORDS) words[lsb / 32u + 1u] = (uint32_t)(pair >> 32);
}

/* VERDICT, 64 bits */
#define KA_AVD_RULE_ID_SHIFT      0u
#define KA_AVD_RULE_ID_MASK       0x000000000000FFFFull
#define KA_AVD_ACTION_SHIFT       16u
#define KA_AVD_ACTION_MASK        0x0000000000FF0000ull
#define KA_AVD_GENERATION_SHIFT   24u
#define KA_AVD_GENERATION_MASK    0x00000000FF000000ull
#define KA_AVD_HIT_SHIFT          32u
#define KA_AVD_HIT_MASK           0x0000000100000000ull
#define KA_AVD_NON_IP_SHIFT       33u
#define KA_AVD_NON_IP_MASK        0x0000000200000000ull
#define KA_AVD_UNPARSED_SHIFT     34u
#define KA_AVD_UNPARSED_MASK      0x0000000400000000ull
#define KA_AVD_UNPROGRAMMED_SHIFT 35u
#define KA_AVD_UNPROGRAMMED_MASK  0x0000000800000000ull
#define KA_AVD_ERROR_SHIFT        36u
#define KA_AVD_ERROR_MASK         0x0000001000000000ull
#define KA_AVD_L4_STATE_SHIFT     37u
#define KA_AVD_L4_STATE_MASK      0x0000006000000000ull
#define KA_AVD_IPV6_SHIFT         39u
#define KA_AVD_IPV6_MASK          0x0000008000000000ull
#define KA_AVD_PORT_SHIFT         40u
#define KA_AVD_PORT_MASK          0x0000030000000000ull

#endif
