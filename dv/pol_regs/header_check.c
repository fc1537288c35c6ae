#include <stdio.h>
#include <stdlib.h>

#include "kt_pol_regs.h"

/* The range rule in 128-bit arithmetic */
static int fits_wide(uint32_t man, uint32_t exp, uint32_t tol)
{
  unsigned __int128 sum = ((unsigned __int128)16383 * man) << exp;
  sum += (unsigned __int128)tol << 24;
  return sum < ((unsigned __int128)1 << 56);
}

static long failures;

static void expect(int ok, const char *what)
{
  if (!ok) {
    printf("ERROR %s\n", what);
    failures++;
  }
}

int main(void)
{
  long cases = 0;
  long mismatches = 0;

  /* OFFSETS AND FIELDS */
  expect(KP_REG_CLASS(15) == 0x07Cu && KP_REG_PROF_T(15) == 0x0F8u && KP_REG_PROF_TOL(15) == 0x0FCu,
         "class and profile offsets");
  expect(KP_REG_PKTS_GREEN == 0x100u && KP_REG_SCRUB_INV == 0x160u && KP_REG_PVD_OUT == 0x178u
           && KP_COUNTER_HIGH(KP_REG_PVD_OUT) == 0x17Cu && KP_REG_PVD_OUT - KP_REG_PKTS_GREEN == 8u * (KP_COUNTERS - 1u),
         "counter offsets");
  expect(KP_FIELD_GET(KP_ID_VALUE, KP_ID_ENGINE) == 0x4B50u && KP_FIELD_GET(KP_ID_VALUE, KP_ID_MAJOR) == 1u
           && KP_FIELD_GET(KP_ID_VALUE, KP_ID_MINOR) == 1u,
         "ID fields");
  expect(KP_CLASS_WORD(1, 5, 0, 1, 1, 0) == 0x435u && KP_CLASS_WORD(0, 0, 1, 15, 0, 1) == 0xBE0u,
         "class words");
  expect(KP_PROF_T_WORD(0xABCDu, 3u) == 0x0003ABCDu, "byte time word");

  /* RANGE BOUNDARY */
  expect(!kp_profile_fits(50000u, 26u, 1018367296u), "sum of exactly 2^56 refused");
  expect(kp_profile_fits(50000u, 26u, 1018367295u), "sum of 2^56 - 2^24 accepted");
  expect(kp_profile_fits(2048u, 31u, 262143u) && !kp_profile_fits(2048u, 31u, 262144u),
         "tolerance limit at EXP 31");
  expect(!kp_profile_fits(2049u, 31u, 0u), "byte time alone out of range");
  expect(kp_profile_fits(40000u, 25u, 0x3FFFFFFFu) && kp_profile_fits(41943u, 5u, 0x3FFFFFFFu),
         "100 kb/s and 100 Gb/s with the largest tolerance");

  /* RANDOM PAIRS */
  srand(1);
  for (long i = 0; i < 2000000; i++) {
    uint32_t man = (uint32_t)rand() & 0xFFFFu;
    uint32_t exp = (uint32_t)rand() & 0x1Fu;
    uint32_t tol = ((uint32_t)rand() ^ ((uint32_t)rand() << 15)) & KP_PROF_TOL_MASK;
    if (i & 1) tol >>= rand() & 31;
    if (i % 7 == 0) man >>= rand() & 15;
    mismatches += fits_wide(man, exp, tol) != kp_profile_fits(man, exp, tol);
    cases++;
  }
  expect(mismatches == 0, "kp_profile_fits against the wide rule");

  printf("pol_regs header: %ld random pairs, %ld mismatches, %ld failures\n", cases, mismatches, failures);
  return failures != 0;
}
