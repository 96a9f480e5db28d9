/*
 * Testbench MLP, bit-identical to dv/model/mlp.py. Imported as
 *   import "DPI-C" function void ftb_mlp_eval_head(input bit [511:0] feat,
 *                                                  input bit head,
 *                                                  output bit [63:0] result);
 * feat is mlp_req_feat_o, head is mlp_req_head_o and result is
 * mlp_rsp_data_i. ftb_mlp_eval(feat, result) is the main head alone. Only
 * integer arithmetic is used, so no compiler option or math library can
 * change a result.
 */
#include <stdint.h>

#ifdef FTB_MLP_STANDALONE
typedef uint32_t svBitVecVal;
typedef uint8_t svBit;
#else
#include "svdpi.h"
#endif

#define FRAC 30
#define SIGMA_DENSE 1024
#define SIGMA_HASHED 16
#define SIGMA_BIAS (-128)
#define COLOR_BIAS 32
#define CONTROL_SIGMA 30
#define CONTROL_COLOR 31
#define CONTROL_LIMIT 1024
#define NEGATIVE_LIMIT 512
#define PROPOSAL_DENSE 1536
#define PROPOSAL_BIAS (-192)

#define FP16_NAN 0x7E00u
#define FP16_POS_INF 0x7C00u
#define FP16_NEG_ONE 0xBC00u

enum { NORMAL, IS_NAN, HIGH, LOW, NEGATIVE };

static int64_t feature_units(uint32_t h)
{
  uint32_t exponent = (h >> 10) & 0x1F;
  int64_t magnitude;

  if (exponent == 0 || exponent == 31)
    return 0;
  magnitude = (int64_t)(1024 + (h & 0x3FF)) << (exponent - 1);
  return (h & 0x8000) ? -magnitude : magnitude;
}

static int control_class(uint32_t h)
{
  uint32_t exponent = (h >> 10) & 0x1F;
  int64_t units;

  if (exponent == 31 && (h & 0x3FF))
    return IS_NAN;
  if (exponent == 31)
    units = (int64_t)1 << 60;
  else if (exponent == 0)
    units = 0;
  else
    units = (int64_t)(1024 + (h & 0x3FF)) << (exponent - 1);
  if (h & 0x8000)
    units = -units;
  if (units >= ((int64_t)CONTROL_LIMIT << 24))
    return HIGH;
  if (units <= -((int64_t)CONTROL_LIMIT << 24))
    return LOW;
  if (units <= -((int64_t)NEGATIVE_LIMIT << 24))
    return NEGATIVE;
  return NORMAL;
}

/* round x * 2^-frac to nearest even, flush below 2^-14, infinity from 2^16 */
static uint32_t fp16_from_signed(int64_t x, int frac)
{
  uint32_t sign = x < 0 ? 0x8000u : 0;
  uint64_t n = x < 0 ? (uint64_t)0 - (uint64_t)x : (uint64_t)x;
  uint64_t q, rest, half;
  int length = 0, drop, e;

  if (n == 0)
    return 0;
  while (length < 64 && (n >> length) != 0)
    length++;
  drop = length - 11;
  if (drop > 0) {
    q = n >> drop;
    rest = n & (((uint64_t)1 << drop) - 1);
    half = (uint64_t)1 << (drop - 1);
    if (rest > half || (rest == half && (q & 1)))
      q++;
    if (q == 2048) {
      q = 1024;
      drop++;
    }
  } else {
    q = n << -drop;
  }
  e = drop - frac;
  if (e < -24)
    return sign;
  if (e >= 6)
    return sign | FP16_POS_INF;
  return sign | ((uint32_t)(e + 25) << 10) | (uint32_t)(q - 1024);
}

/* feature 31 of a proposal request: +inf in [512, 1024), NaN in (-1024, -512] */
static uint32_t proposal_special(uint32_t h)
{
  uint32_t exponent = (h >> 10) & 0x1F;
  int64_t units;

  if (exponent == 0 || exponent == 31)
    return 0;
  units = (int64_t)(1024 + (h & 0x3FF)) << (exponent - 1);
  if (units < ((int64_t)NEGATIVE_LIMIT << 24) || units >= ((int64_t)CONTROL_LIMIT << 24))
    return 0;
  return (h & 0x8000) ? FP16_NAN : FP16_POS_INF;
}

static void proposal_head(const svBitVecVal *feat, svBitVecVal *result)
{
  uint32_t h0 = feat[0] & 0xFFFF, h2 = feat[1] & 0xFFFF;
  uint32_t h30 = feat[15] & 0xFFFF, h31 = feat[15] >> 16;
  int64_t total;
  uint32_t sigma;
  int sigma_class = control_class(h30);

  if (sigma_class == IS_NAN || sigma_class == LOW) {
    sigma = FP16_NAN;
  } else if (sigma_class == HIGH) {
    sigma = FP16_POS_INF;
  } else if (sigma_class == NEGATIVE) {
    sigma = FP16_NEG_ONE;
  } else if (proposal_special(h31)) {
    sigma = proposal_special(h31);
  } else {
    total = PROPOSAL_DENSE * (feature_units(h0) + feature_units(h2)) +
            (int64_t)PROPOSAL_BIAS * ((int64_t)1 << 24);
    sigma = fp16_from_signed(total > 0 ? total : 0, FRAC);
  }
  result[0] = sigma;
  result[1] = 0;
}

void ftb_mlp_eval(const svBitVecVal *feat, svBitVecVal *result)
{
  uint32_t h[32];
  int64_t v[32];
  int64_t total;
  uint32_t sigma, red, green, blue;
  int j, level, sigma_class, color_class;

  for (j = 0; j < 32; j++) {
    h[j] = (feat[j / 2] >> (16 * (j % 2))) & 0xFFFF;
    v[j] = feature_units(h[j]);
  }

  sigma_class = control_class(h[CONTROL_SIGMA]);
  if (sigma_class == IS_NAN || sigma_class == LOW) {
    sigma = FP16_NAN;
  } else if (sigma_class == HIGH) {
    sigma = FP16_POS_INF;
  } else if (sigma_class == NEGATIVE) {
    sigma = FP16_NEG_ONE;
  } else {
    total = SIGMA_DENSE * (v[0] + v[2]) + (int64_t)SIGMA_BIAS * ((int64_t)1 << 24);
    for (level = 2; level < 15; level++)
      total += SIGMA_HASHED * v[2 * level];
    sigma = fp16_from_signed(total > 0 ? total : 0, FRAC);
  }

  color_class = control_class(h[CONTROL_COLOR]);
  if (color_class == IS_NAN || color_class == HIGH) {
    red = green = blue = FP16_NAN;
  } else if (color_class == LOW) {
    red = 0x4000;
    green = 0xB800;
    blue = FP16_POS_INF;
  } else {
    red = fp16_from_signed(32 * v[1] + ((int64_t)COLOR_BIAS << 24), FRAC);
    green = fp16_from_signed(32 * v[3] + ((int64_t)COLOR_BIAS << 24), FRAC);
    total = -16 * v[1] - 16 * v[3] + ((int64_t)COLOR_BIAS << 24);
    for (level = 2; level < 15; level++)
      total += v[2 * level + 1];
    blue = fp16_from_signed(total, FRAC);
  }

  result[0] = sigma | (red << 16);
  result[1] = green | (blue << 16);
}

void ftb_mlp_eval_head(const svBitVecVal *feat, svBit head, svBitVecVal *result)
{
  if (head & 1)
    proposal_head(feat, result);
  else
    ftb_mlp_eval(feat, result);
}
