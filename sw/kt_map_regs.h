#ifndef KT_MAP_REGS_H
#define KT_MAP_REGS_H

#include <stdint.h>

/* Field access for the SHIFT and MASK pairs below (MASK is in place) */
#define KT_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define KT_FIELD_SET(field, x) (((x) << field##_SHIFT) & field##_MASK)

/* REGISTER OFFSETS */
#define KT_REG_ID           0x000u
#define KT_REG_CTRL         0x004u
#define KT_REG_ENT_THR      0x008u
#define KT_REG_TSCALE       0x00Cu
#define KT_REG_AGE_TIMEOUT  0x010u
#define KT_REG_AGE_INTERVAL 0x014u
#define KT_REG_CMD          0x018u
#define KT_REG_STATUS       0x01Cu
#define KT_REG_OCCUPANCY    0x020u
#define KT_REG_INFLIGHT     0x024u

/* Counters, 64 bits, wrapping, as a low word at the offset below and a high
 * word 4 above. Read the low word first, because that read latches the high
 * word of the same count for the next high-word read. To preset or clear a
 * counter, write the high word first, and the low-word write then stores
 * both. One latch serves every counter, so keep each pair of accesses
 * together. */
#define KT_REG_RX_PKTS      0x100u
#define KT_REG_RX_PORT(n)   (0x108u + 8u * (n)) /* n = 0 to 3 */
#define KT_REG_RX_STALLS    0x128u
#define KT_REG_NOT_KEYED    0x130u
#define KT_REG_NO_L4        0x138u
#define KT_REG_PARSE_ERR    0x140u
#define KT_REG_LATE_KEEP    0x148u
#define KT_REG_LEN_SAT      0x150u
#define KT_REG_HITS         0x158u
#define KT_REG_NEW_FLOWS    0x160u
#define KT_REG_EVICTED      0x168u
#define KT_REG_AGED         0x170u
#define KT_REG_FLUSHED      0x178u
#define KT_REG_ENT_LOW      0x180u
#define KT_REG_VERDICTS     0x188u
#define KT_REG_EXPORTS      0x190u
#define KT_COUNTER_HIGH(offset) ((offset) + 4u)
#define KT_COUNTERS         19u

/* Shadow bank node window */
#define KT_REG_NODE(i)      (0x400u + 4u * (i)) /* i = 0 to 254 */
#define KT_NODES            255u
#define KT_TREE_LEVELS      8u

/* RESET VALUES */
#define KT_ID_VALUE           0x4B540100u
#define KT_CTRL_RESET         0x00000A80u
#define KT_ENT_THR_RESET      0x00000000u
#define KT_TSCALE_RESET       0x00000000u
#define KT_AGE_TIMEOUT_RESET  0xFFFFFFFFu
#define KT_AGE_INTERVAL_RESET 0x00000000u
#define KT_OCCUPANCY_RESET    0x00000000u
#define KT_INFLIGHT_RESET     0x00000000u
#define KT_COUNTER_RESET      0x00000000u

/* ID: block identifier, major and minor version (1.0) */
#define KT_ID_BLOCK_SHIFT 16u
#define KT_ID_BLOCK_MASK  0xFFFF0000u
#define KT_ID_MAJOR_SHIFT 8u
#define KT_ID_MAJOR_MASK  0x0000FF00u
#define KT_ID_MINOR_SHIFT 0u
#define KT_ID_MINOR_MASK  0x000000FFu

#define KT_ID_BLOCK 0x4B54u
#define KT_ID_MAJOR 1u
#define KT_ID_MINOR 0u

/* CTRL */
#define KT_CTRL_PORT_MODE_SHIFT 0u
#define KT_CTRL_PORT_MODE_MASK  0x00000001u
#define KT_CTRL_KEY_V6_SHIFT    1u
#define KT_CTRL_KEY_V6_MASK     0x00000002u
#define KT_CTRL_ENT_M_SHIFT     2u
#define KT_CTRL_ENT_M_MASK      0x0000000Cu
#define KT_CTRL_ENT_N_SHIFT     4u
#define KT_CTRL_ENT_N_MASK      0x000000F0u
#define KT_CTRL_WEXP_SHIFT      8u
#define KT_CTRL_WEXP_MASK       0x00000F00u

#define KT_PORT_MODE_1X100G 0u
#define KT_PORT_MODE_4X25G  1u
#define KT_ENT_M_64         0u
#define KT_ENT_M_128        1u
#define KT_ENT_M_256        2u
#define KT_ENT_N_MIN        4u
#define KT_ENT_N_MAX        8u
#define KT_WEXP_MIN         8u
#define KT_WEXP_MAX         12u

/* ENT_THR, Q0.16 */
#define KT_ENT_THR_SHIFT 0u
#define KT_ENT_THR_MASK  0x0000FFFFu

/* TSCALE, time unit 2^s ns */
#define KT_TSCALE_SHIFT 0u
#define KT_TSCALE_MASK  0x0000001Fu
#define KT_TSCALE_MAX   20u

/* CMD, write only */
#define KT_CMD_FLUSH  0x00000001u
#define KT_CMD_COMMIT 0x00000002u

/* STATUS */
#define KT_STATUS_INIT_DONE   0x00000001u
#define KT_STATUS_FLUSH_BUSY  0x00000002u
#define KT_STATUS_ACTIVE_BANK 0x00000004u
#define KT_STATUS_BANK0_VALID 0x00000008u
#define KT_STATUS_BANK1_VALID 0x00000010u
#define KT_STATUS_SHADOW_BUSY 0x00000020u
#define KT_STATUS_IDLE        0x00000040u
#define KT_STATUS_ACTIVE_BANK_SHIFT 2u

/* OCCUPANCY */
#define KT_OCCUPANCY_SHIFT 0u
#define KT_OCCUPANCY_MASK  0x00003FFFu

/* INFLIGHT */
#define KT_INFLIGHT_BANK0_SHIFT 0u
#define KT_INFLIGHT_BANK0_MASK  0x000000FFu
#define KT_INFLIGHT_BANK1_SHIFT 8u
#define KT_INFLIGHT_BANK1_MASK  0x0000FF00u

/* NODE */
#define KT_NODE_LEAF_SHIFT   31u
#define KT_NODE_LEAF_MASK    0x80000000u
#define KT_NODE_FSEL_SHIFT   16u
#define KT_NODE_FSEL_MASK    0x000F0000u
#define KT_NODE_THR_SHIFT    0u
#define KT_NODE_THR_MASK     0x0000FFFFu
#define KT_NODE_CLASS_SHIFT  0u /* leaf */
#define KT_NODE_CLASS_MASK   0x0000000Fu
#define KT_NODE_ACTION_SHIFT 4u /* leaf */
#define KT_NODE_ACTION_MASK  0x00000030u

#define KT_NODE_TEST_WORD(fsel, thr) \
  (KT_FIELD_SET(KT_NODE_FSEL, (uint32_t)(fsel)) | KT_FIELD_SET(KT_NODE_THR, (uint32_t)(thr)))
#define KT_NODE_LEAF_WORD(cls, action)                              \
  (KT_NODE_LEAF_MASK | KT_FIELD_SET(KT_NODE_CLASS, (uint32_t)(cls)) \
   | KT_FIELD_SET(KT_NODE_ACTION, (uint32_t)(action)))

/* Heap index of node j on level L; a test goes to 2j + 1 on feature >= threshold */
#define KT_NODE_INDEX(level, j) ((1u << (level)) - 1u + (j))

/* Feature selects */
#define KT_FEAT_LEN      0u
#define KT_FEAT_IAT      1u
#define KT_FEAT_COUNT    2u
#define KT_FEAT_LEN_MEAN 3u
#define KT_FEAT_LEN_VAR  4u
#define KT_FEAT_IAT_MEAN 5u
#define KT_FEAT_IAT_VAR  6u
#define KT_FEAT_ENTROPY  7u
#define KT_FEAT_SPORT    8u
#define KT_FEAT_DPORT    9u
#define KT_FEAT_PROTO    10u
#define KT_FEAT_PORT     11u
#define KT_FEAT_FLAGS    12u /* verdict flag bits 0 to 8, new flow to tree bank */

/* FLOW INDEX */
#define KT_FLOW_WAY_SHIFT 0u
#define KT_FLOW_WAY_MASK  0x0003u
#define KT_FLOW_SET_SHIFT 2u
#define KT_FLOW_SET_MASK  0x1FFCu
#define KT_SETS           2048u
#define KT_WAYS           4u

/* VERDICT RECORD (64 bits) */
#define KT_VRD_FLOW_SHIFT    0u
#define KT_VRD_FLOW_MASK     UINT64_C(0x0000000000001FFF)
#define KT_VRD_CLASS_SHIFT   13u
#define KT_VRD_CLASS_MASK    UINT64_C(0x000000000001E000)
#define KT_VRD_ACTION_SHIFT  17u
#define KT_VRD_ACTION_MASK   UINT64_C(0x0000000000060000)
#define KT_VRD_ENTROPY_SHIFT 19u
#define KT_VRD_ENTROPY_MASK  UINT64_C(0x0000000007F80000)
#define KT_VRD_SEQ_SHIFT     27u
#define KT_VRD_SEQ_MASK      UINT64_C(0x000007FFF8000000)
#define KT_VRD_FLAGS_SHIFT   43u
#define KT_VRD_FLAGS_MASK    UINT64_C(0x001FF80000000000)

#define KT_VRD_NEW_FLOW    (UINT64_C(1) << 43)
#define KT_VRD_VICTIM      (UINT64_C(1) << 44)
#define KT_VRD_EXP_PHASE   (UINT64_C(1) << 45)
#define KT_VRD_ENT_LOW     (UINT64_C(1) << 46)
#define KT_VRD_ENT_INVALID (UINT64_C(1) << 47)
#define KT_VRD_NO_L4       (UINT64_C(1) << 48)
#define KT_VRD_NOT_KEYED   (UINT64_C(1) << 49)
#define KT_VRD_PARSE_ERR   (UINT64_C(1) << 50)
#define KT_VRD_TREE_BANK   (UINT64_C(1) << 51)
#define KT_VRD_NO_PROGRAM  (UINT64_C(1) << 52)

/* EXPORT RECORD (256 bits, bit b in word b / 64 of four little-endian words) */
#define KT_EXP_REASON_LSB      0u
#define KT_EXP_REASON_WIDTH    2u
#define KT_EXP_FLOW_LSB        2u
#define KT_EXP_FLOW_WIDTH      13u
#define KT_EXP_TAG_LSB         15u
#define KT_EXP_TAG_WIDTH       24u
#define KT_EXP_COUNT_LSB       39u
#define KT_EXP_COUNT_WIDTH     16u
#define KT_EXP_LAST_LSB        55u
#define KT_EXP_LAST_WIDTH      32u
#define KT_EXP_IAT_VAR_LSB     87u
#define KT_EXP_IAT_VAR_WIDTH   26u
#define KT_EXP_IAT_MEAN_LSB    113u
#define KT_EXP_IAT_MEAN_WIDTH  33u
#define KT_EXP_LEN_VAR_LSB     146u
#define KT_EXP_LEN_VAR_WIDTH   26u
#define KT_EXP_LEN_MEAN_LSB    172u
#define KT_EXP_LEN_MEAN_WIDTH  33u
#define KT_EXP_OP_TIME_LSB     205u
#define KT_EXP_OP_TIME_WIDTH   32u
#define KT_EXP_NEXT_SEQ_LSB    237u
#define KT_EXP_NEXT_SEQ_WIDTH  16u

#define KT_EXP_REASON_EVICTED 1u
#define KT_EXP_REASON_AGED    2u
#define KT_EXP_REASON_FLUSHED 3u

/* Statistics formats: means u16.17, variances a 6-bit exponent over a 20-bit mantissa */
#define KT_MEAN_FRAC_BITS 17u
#define KT_VAR_MAN_SHIFT  0u
#define KT_VAR_MAN_MASK   0x000FFFFFu
#define KT_VAR_EXP_SHIFT  20u
#define KT_VAR_EXP_MASK   0x03F00000u

#define KT_EXP_FIELD(rec, name) kt_exp_field((rec), KT_EXP_##name##_LSB, KT_EXP_##name##_WIDTH)

static inline uint64_t kt_exp_field(const uint64_t rec[4], unsigned lsb, unsigned width)
{
  unsigned word = lsb / 64u;
  unsigned shift = lsb % 64u;
  uint64_t value = rec[word] >> shift;

  if (shift != 0u && shift + width > 64u) value |= rec[word + 1u] << (64u - shift);
  return width >= 64u ? value : value & ((UINT64_C(1) << width) - 1u);
}

#endif /* KT_MAP_REGS_H */
