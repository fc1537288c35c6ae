#ifndef KT_POL_REGS_H
#define KT_POL_REGS_H

#include <stdint.h>

/* Field access for the SHIFT and MASK pairs below (MASK is in place) */
#define KP_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define KP_FIELD_SET(field, x) (((x) << field##_SHIFT) & field##_MASK)

/* REGISTER OFFSETS */
#define KP_REG_ID           0x000u
#define KP_REG_CTRL         0x004u
#define KP_REG_STATUS       0x008u
#define KP_REG_MAX_TOL      0x00Cu
#define KP_REG_CLASS(c)     (0x040u + 4u * (c)) /* c = 0 to 15 */
#define KP_REG_PROF_T(p)    (0x080u + 8u * (p)) /* p = 0 to 15 */
#define KP_REG_PROF_TOL(p)  (0x084u + 8u * (p)) /* commits PROF_T's shadow */
#define KP_CLASSES          16u
#define KP_PROFILES         16u

/* Counters, 64 bits, wrapping, as a low word at the offset below and a high
 * word 4 above. Read the low word first, because that read latches the high
 * word of the same count for the next high-word read. To preset or clear a
 * counter, write the high word first, and the low-word write then stores
 * both. One latch serves every counter, so keep each pair of accesses
 * together. */
#define KP_REG_PKTS_GREEN   0x100u
#define KP_REG_PKTS_YELLOW  0x108u
#define KP_REG_PKTS_RED     0x110u
#define KP_REG_BYTES_GREEN  0x118u
#define KP_REG_BYTES_YELLOW 0x120u
#define KP_REG_BYTES_RED    0x128u
#define KP_REG_DROP_RED     0x130u
#define KP_REG_DROP_PACE    0x138u
#define KP_REG_SHARED       0x140u
#define KP_REG_UNMETERED    0x148u
#define KP_REG_NOT_KEYED    0x150u
#define KP_REG_IN_STALLS    0x158u
#define KP_REG_SCRUB_INV    0x160u
#define KP_REG_TIME_STEPS   0x168u
#define KP_REG_LEN_SAT      0x170u
#define KP_REG_PVD_OUT      0x178u
#define KP_COUNTER_HIGH(offset) ((offset) + 4u)
#define KP_COUNTERS         16u

/* RESET VALUES */
#define KP_ID_VALUE       0x4B500101u
#define KP_CTRL_RESET     0x00000000u
#define KP_MAX_TOL_RESET  0x00000000u
#define KP_CLASS_RESET    0x00000000u
#define KP_PROF_RESET     0x00000000u
#define KP_COUNTER_RESET  0x00000000u

/* ID */
#define KP_ID_ENGINE_SHIFT 16u
#define KP_ID_ENGINE_MASK  0xFFFF0000u
#define KP_ID_MAJOR_SHIFT  8u
#define KP_ID_MAJOR_MASK   0x0000FF00u
#define KP_ID_MINOR_SHIFT  0u
#define KP_ID_MINOR_MASK   0x000000FFu

/* CTRL, applied to frames whose first beat follows the write */
#define KP_CTRL_PORT_MODE_SHIFT 0u
#define KP_CTRL_PORT_MODE_MASK  0x00000001u
#define KP_CTRL_KEY_V6_SHIFT    1u
#define KP_CTRL_KEY_V6_MASK     0x00000002u

/* STATUS */
#define KP_STATUS_INIT_DONE 0x00000001u
#define KP_STATUS_STEP_BUSY 0x00000002u

/* MAX_TOL, ns */
#define KP_MAX_TOL_SHIFT 0u
#define KP_MAX_TOL_MASK  0x3FFFFFFFu

/* CLASS */
#define KP_CLASS_A_PROF_SHIFT   0u
#define KP_CLASS_A_PROF_MASK    0x0000000Fu
#define KP_CLASS_A_EN_SHIFT     4u
#define KP_CLASS_A_EN_MASK      0x00000010u
#define KP_CLASS_B_PROF_SHIFT   5u
#define KP_CLASS_B_PROF_MASK    0x000001E0u
#define KP_CLASS_B_EN_SHIFT     9u
#define KP_CLASS_B_EN_MASK      0x00000200u
#define KP_CLASS_B_PACER_SHIFT  10u
#define KP_CLASS_B_PACER_MASK   0x00000400u
#define KP_CLASS_RED_DROP_SHIFT 11u
#define KP_CLASS_RED_DROP_MASK  0x00000800u

#define KP_CLASS_WORD(a_en, a_prof, b_en, b_prof, b_pacer, red_drop)                       \
  (KP_FIELD_SET(KP_CLASS_A_PROF, (uint32_t)(a_prof))                                        \
   | KP_FIELD_SET(KP_CLASS_A_EN, (uint32_t)(a_en))                                          \
   | KP_FIELD_SET(KP_CLASS_B_PROF, (uint32_t)(b_prof))                                      \
   | KP_FIELD_SET(KP_CLASS_B_EN, (uint32_t)(b_en))                                          \
   | KP_FIELD_SET(KP_CLASS_B_PACER, (uint32_t)(b_pacer))                                    \
   | KP_FIELD_SET(KP_CLASS_RED_DROP, (uint32_t)(red_drop)))

/* PROF_T, byte time MAN * 2^(EXP - 24) ns */
#define KP_PROF_T_MAN_SHIFT 0u
#define KP_PROF_T_MAN_MASK  0x0000FFFFu
#define KP_PROF_T_EXP_SHIFT 16u
#define KP_PROF_T_EXP_MASK  0x001F0000u
#define KP_T_FRAC_BITS      24u

#define KP_PROF_T_WORD(man, exp) \
  (KP_FIELD_SET(KP_PROF_T_MAN, (uint32_t)(man)) | KP_FIELD_SET(KP_PROF_T_EXP, (uint32_t)(exp)))

/* PROF_TOL, tolerance or horizon in ns */
#define KP_PROF_TOL_SHIFT 0u
#define KP_PROF_TOL_MASK  0x3FFFFFFFu

/* A PROF_TOL write is refused when 16383 * MAN * 2^EXP + TOL * 2^24 >= 2^56 */
#define KP_LEN_MAX        16383u
#define KP_RANGE_LOG2     56u

static inline int kp_profile_fits(uint32_t man, uint32_t exp, uint32_t tol)
{
  /* Bits of the span below 2^24 cannot carry into 2^56, so compare in units of 2^24 */
  uint64_t span = (uint64_t)KP_LEN_MAX * (man & 0xFFFFu);
  uint64_t head;
  exp &= 0x1Fu;
  tol &= KP_PROF_TOL_MASK;
  if (exp >= KP_T_FRAC_BITS) {
    if (span >= (1ull << (KP_RANGE_LOG2 - exp))) return 0;
    head = span << (exp - KP_T_FRAC_BITS);
  } else {
    head = span >> (KP_T_FRAC_BITS - exp);
  }
  return head + tol < (1ull << (KP_RANGE_LOG2 - KP_T_FRAC_BITS));
}

#endif
