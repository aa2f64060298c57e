/* Eder-QRS model datapath arithmetic */
#include <math.h>
#include <stdlib.h>

#include "eqr_model.h"

int64_t eqr_rnd(int64_t x, int s) {
  if (s <= 0) return x;
  /* Widen so that the rounding constant of a shift of 63 cannot overflow */
  return (int64_t)(((__int128)x + ((__int128)1 << (s - 1))) >> s);
}

int64_t eqr_sat(int64_t x, int w) {
  int64_t hi = ((int64_t)1 << (w - 1)) - 1;
  int64_t lo = -((int64_t)1 << (w - 1));
  if (x > hi) return hi;
  if (x < lo) return lo;
  return x;
}

int64_t eqr_sext(uint64_t x, int w) {
  uint64_t mask = (w >= 64) ? ~0ull : ((1ull << w) - 1);
  uint64_t sign = 1ull << (w - 1);
  x &= mask;
  return (int64_t)((x ^ sign) - sign);
}

int eqr_window_bits(void) {
  int bits = 0;
  while ((1 << bits) < MAX_WINDOW) bits++;
  return bits;
}

int eqr_acc_w(void) { return PROD_W + eqr_window_bits(); }

int eqr_out_shift(void) { return eqr_window_bits() + 18; }

/* Build the sine and slope tables from their formulas */
static int nco_sine[256];
static int nco_slope[256];

static void nco_tables(void) {
  static int built;
  if (built) return;
  double k = (1.0 + cos(EQR_PI / 1024.0)) / 2.0;
  for (int a = 0; a < 256; a++) {
    double theta = EQR_PI / 2.0 * (a + 0.5) / 256.0;
    nco_sine[a] = (int)floor(ldexp(k * sin(theta), 21) + 0.5);
    nco_slope[a] = (int)floor(ldexp(k * sin(theta) * EQR_PI / 4.0, 12) + 0.5);
  }
  built = 1;
}

int eqr_nco_table(int a) {
  nco_tables();
  return nco_sine[a & 255];
}

int eqr_nco_slope(int a) {
  nco_tables();
  return nco_slope[a & 255];
}

/* First-order corrected quadrant-zero sine or cosine, limited to 20 bits */
static int64_t nco_output(int64_t first_order) {
  int64_t value = eqr_rnd(first_order, 2);
  return value > NCO_MAX ? NCO_MAX : value;
}

void eqr_nco(uint32_t phi, int *sin_out, int *cos_out) {
  int quadrant = (int)(phi >> 30);
  int address = (int)((phi >> 22) & 255);
  int64_t offset = (int64_t)(phi & 0x3FFFFF) - (1 << 21);
  int64_t dt = eqr_rnd(offset, 10);

  int64_t s1 = eqr_nco_table(address) + eqr_rnd(eqr_nco_slope(255 - address) * dt, 10);
  int64_t c1 = eqr_nco_table(255 - address) - eqr_rnd(eqr_nco_slope(address) * dt, 10);
  int s = (int)nco_output(s1);
  int c = (int)nco_output(c1);

  switch (quadrant) {
    case 0: *sin_out = s; *cos_out = c; break;
    case 1: *sin_out = c; *cos_out = -s; break;
    case 2: *sin_out = -s; *cos_out = -c; break;
    default: *sin_out = -c; *cos_out = s; break;
  }
}

/* IQ correction, bit-true and unrounded, in 1/16 ADC LSB */
void eqr_correct(const struct cal_bank *bank, int raw_i, int raw_q, int *out_i, int *out_q,
                 int *clipped, double *ideal_i, double *ideal_q) {
  int64_t dc_i = eqr_sext(bank->dc & 0xFFF, 12);
  int64_t dc_q = eqr_sext((bank->dc >> 16) & 0xFFF, 12);
  int64_t m00 = eqr_sext(bank->iq_m0 & 0xFFFF, 16);
  int64_t m01 = eqr_sext(bank->iq_m0 >> 16, 16);
  int64_t m10 = eqr_sext(bank->iq_m1 & 0xFFFF, 16);
  int64_t m11 = eqr_sext(bank->iq_m1 >> 16, 16);
  int64_t xi = raw_i - dc_i;
  int64_t xq = raw_q - dc_q;
  int64_t pi = m00 * xi + m01 * xq;
  int64_t pq = m10 * xi + m11 * xq;
  int64_t ri = eqr_rnd(pi, CORR_SHIFT);
  int64_t rq = eqr_rnd(pq, CORR_SHIFT);

  *out_i = (int)eqr_sat(ri, CS_W);
  *out_q = (int)eqr_sat(rq, CS_W);
  *clipped = (*out_i != ri) || (*out_q != rq);
  *ideal_i = ldexp((double)pi, -CORR_SHIFT);
  *ideal_q = ldexp((double)pq, -CORR_SHIFT);
}

/* Discriminator settings */
void eqr_disc_decode(const struct tone_cal *tc, struct disc_cal *dc) {
  dc->shift = (int)(tc->disc_shift & 63);
  dc->centre_i = eqr_sext(tc->centre_i, 18);
  dc->centre_q = eqr_sext(tc->centre_q, 18);
  dc->rot_re = eqr_sext(tc->rot & 0xFFFF, 16);
  dc->rot_im = eqr_sext(tc->rot >> 16, 16);

  const uint32_t normals[3] = {tc->b01, tc->b02, tc->b12};
  const uint32_t offsets[3] = {tc->e01, tc->e02, tc->e12};
  for (int m = 0; m < 3; m++) {
    dc->a[m] = eqr_sext(normals[m] & 0xFFFF, 16);
    dc->b[m] = eqr_sext(normals[m] >> 16, 16);
    dc->e[m] = eqr_sext(offsets[m], 20);
  }

  dc->guard = tc->guard & 0x1FFFFF;
  dc->conf_lo = tc->conf_lo & 0x1FFFFF;
  dc->conf_hi = tc->conf_hi & 0x1FFFFF;
  dc->radius2 = ((uint64_t)(tc->radius2_hi & 0xFF) << 32) | tc->radius2_lo;
}

/* Pick the region from the boundary signs, rows in order */
static int region(double s01, double s02, double s12, double *margin) {
  if (s01 < 0 && s02 < 0) {
    *margin = fmin(fabs(s01), fabs(s02));
    return STATE_0;
  }
  if (s01 >= 0 && s12 < 0) {
    *margin = fmin(fabs(s01), fabs(s12));
    return STATE_1;
  }
  if (s02 >= 0 && s12 >= 0) {
    *margin = fmin(fabs(s02), fabs(s12));
    return STATE_LEAK;
  }
  *margin = 0;
  return STATE_NONE;
}

/* Limit to the signed w-bit range */
static double clip(double x, int w) {
  double hi = ldexp(1.0, w - 1) - 1.0;
  double lo = -ldexp(1.0, w - 1);
  return x > hi ? hi : x < lo ? lo : x;
}

/* Confidence code of a result without GUARD */
static int confidence(int64_t margin, const struct disc_cal *dc) {
  if (margin >= dc->conf_hi) return 3;
  if (margin >= dc->conf_lo) return 2;
  return 1;
}

void eqr_discriminate(const struct disc_cal *dc, int64_t s_re, int64_t s_im, struct disc_out *out) {
  /* Bit-true path */
  int64_t zr = eqr_rnd(s_re, dc->shift);
  int64_t zi = eqr_rnd(s_im, dc->shift);
  int saturated = 0;
  if (eqr_sat(zr, 18) != zr || eqr_sat(zi, 18) != zi) saturated = 1;
  zr = eqr_sat(zr, 18);
  zi = eqr_sat(zi, 18);

  int64_t x = zr - dc->centre_i;
  int64_t y = zi - dc->centre_q;
  int64_t ur = eqr_rnd(dc->rot_re * x - dc->rot_im * y, 14);
  int64_t vr = eqr_rnd(dc->rot_re * y + dc->rot_im * x, 14);
  int64_t u = eqr_sat(ur, 20);
  int64_t v = eqr_sat(vr, 20);
  if (u != ur || v != vr) saturated = 1;

  int64_t s_fixed[3];
  for (int m = 0; m < 3; m++) s_fixed[m] = eqr_rnd(dc->a[m] * u + dc->b[m] * v, 15) + dc->e[m];
  double region_margin;
  out->fixed_state =
      region((double)s_fixed[0], (double)s_fixed[1], (double)s_fixed[2], &region_margin);
  out->fixed_margin = (int64_t)region_margin;

  /* Mark the boundaries of the state whose distance is the margin, bit 0 for s01 to bit 2 for s12 */
  static const unsigned state_boundaries[3] = {1u | 2u, 1u | 4u, 2u | 4u};
  out->fixed_boundaries = 0;
  for (int m = 0; m < 3 && out->fixed_state != STATE_NONE; m++)
    if (((state_boundaries[out->fixed_state] >> m) & 1) && llabs(s_fixed[m]) == out->fixed_margin)
      out->fixed_boundaries |= 1u << m;
  out->fixed_flags = 0;
  if (saturated) out->fixed_flags |= FLAG_SATURATED;
  if (out->fixed_state == STATE_NONE || out->fixed_margin < dc->guard + ROUNDING_ALLOWANCE)
    out->fixed_flags |= FLAG_GUARD;
  if ((uint64_t)(u * u + v * v) > dc->radius2) out->fixed_flags |= FLAG_OUTLIER;
  out->fixed_conf = (out->fixed_flags & FLAG_GUARD) ? 0 : confidence(out->fixed_margin, dc);

  /* Double-precision state from the exact sum, clipped where the fixed-point path clips */
  double xd = clip(ldexp((double)s_re, -dc->shift), 18) - (double)dc->centre_i;
  double yd = clip(ldexp((double)s_im, -dc->shift), 18) - (double)dc->centre_q;
  double ud = clip(((double)dc->rot_re * xd - (double)dc->rot_im * yd) / 16384.0, 20);
  double vd = clip(((double)dc->rot_re * yd + (double)dc->rot_im * xd) / 16384.0, 20);
  double sd[3];
  for (int m = 0; m < 3; m++)
    sd[m] = ((double)dc->a[m] * ud + (double)dc->b[m] * vd) / 32768.0 + (double)dc->e[m];
  out->state = region(sd[0], sd[1], sd[2], &out->margin);
}

/* Early-decision compare on the exact sum, 1 or 0 when decided, -1 otherwise */
int eqr_early_compare(int64_t s_re, int lo, int hi, int thr_shift) {
  int shift = thr_shift > 62 ? 62 : thr_shift;
  int64_t floor_q = s_re >> shift;
  int64_t ceil_q = -((-s_re) >> shift);
  if (floor_q >= hi) return 1;
  if (ceil_q <= lo) return 0;
  return -1;
}

uint8_t eqr_crc8(unsigned byte) {
  unsigned crc = 0xFF ^ (byte & 0xFF);
  for (int i = 0; i < 8; i++) crc = (crc & 0x80) ? ((crc << 1) ^ 0x2F) : (crc << 1);
  return (uint8_t)(crc & 0xFF);
}
