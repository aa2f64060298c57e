/* Integrator unit reference arithmetic */
#include <stdio.h>
#include <stdlib.h>

#include "eqr_model.h"

#define REPORT_LIMIT 10

/* Discriminator calibration of one tone, as decoded fields */
struct unit_disc {
  int shift;
  int64_t centre_i, centre_q;
  int64_t rot_re, rot_im;
  int64_t a[3], b[3], e[3];
  int64_t guard, conf_lo, conf_hi;
  uint64_t radius2;
  struct disc_cal model;
};

static struct unit_disc unit_cal[8];
static long disagreements;

/* Spec rounding and clipping, exact for every shift up to 63 */
static int64_t spec_rnd(int64_t x, int s) {
  if (s <= 0) return x;
  __int128 sum = (__int128)x + ((__int128)1 << (s - 1));
  return (int64_t)(sum >> s);
}

static int64_t spec_sat(int64_t x, int w) {
  int64_t hi = ((int64_t)1 << (w - 1)) - 1;
  int64_t lo = -((int64_t)1 << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

static void disagree(const char *what, long long a, long long b) {
  disagreements++;
  if (disagreements <= REPORT_LIMIT)
    printf("integ_ref: model and unit reference disagree on %s: model %lld, unit %lld\n", what, a, b);
}

int integ_ref_acc_w(void) { return eqr_acc_w(); }

long long integ_ref_disagreements(void) { return disagreements; }

/* Weighted sum step, S += w D */
void integ_ref_mac(long long *s_re, long long *s_im, int w_re, int w_im, int d_re, int d_im) {
  *s_re += (int64_t)w_re * d_re - (int64_t)w_im * d_im;
  *s_im += (int64_t)w_re * d_im + (int64_t)w_im * d_re;
}

/* Output rounding of the integrated IQ */
long long integ_ref_round(long long s, int bits) {
  int64_t unit = spec_rnd(s, bits);
  int64_t model = eqr_rnd(s, bits);
  if (unit != model) disagree("output rounding", model, unit);
  return unit;
}

/* Early compare: 1 or 0 when decided, -1 otherwise */
int integ_ref_early(long long s_re, int lo, int hi, int thr_shift) {
  __int128 s = s_re;
  int unit = -1;
  if (s >= ((__int128)hi << thr_shift))
    unit = 1;
  else if (s <= ((__int128)lo << thr_shift))
    unit = 0;

  int model = eqr_early_compare(s_re, lo, hi, thr_shift);
  if (unit != model) disagree("early compare", model, unit);
  return unit;
}

/* Store the calibration of one tone and decode it through the model too */
void integ_ref_set_disc(int tone, int shift, int centre_i, int centre_q, int rot_re, int rot_im,
                        int a01, int b01, int e01, int a02, int b02, int e02, int a12, int b12,
                        int e12, int guard, int conf_lo, int conf_hi, long long radius2) {
  struct unit_disc *cal = &unit_cal[tone & 7];
  cal->shift = shift;
  cal->centre_i = centre_i;
  cal->centre_q = centre_q;
  cal->rot_re = rot_re;
  cal->rot_im = rot_im;
  cal->a[0] = a01;
  cal->b[0] = b01;
  cal->e[0] = e01;
  cal->a[1] = a02;
  cal->b[1] = b02;
  cal->e[1] = e02;
  cal->a[2] = a12;
  cal->b[2] = b12;
  cal->e[2] = e12;
  cal->guard = guard;
  cal->conf_lo = conf_lo;
  cal->conf_hi = conf_hi;
  cal->radius2 = (uint64_t)radius2;

  /* Pack the register words the model decodes */
  struct tone_cal regs = {0};
  regs.disc_shift = (uint32_t)shift;
  regs.centre_i = (uint32_t)centre_i & 0x3FFFF;
  regs.centre_q = (uint32_t)centre_q & 0x3FFFF;
  regs.rot = ((uint32_t)rot_im << 16) | ((uint32_t)rot_re & 0xFFFF);
  regs.b01 = ((uint32_t)b01 << 16) | ((uint32_t)a01 & 0xFFFF);
  regs.b02 = ((uint32_t)b02 << 16) | ((uint32_t)a02 & 0xFFFF);
  regs.b12 = ((uint32_t)b12 << 16) | ((uint32_t)a12 & 0xFFFF);
  regs.e01 = (uint32_t)e01 & 0xFFFFF;
  regs.e02 = (uint32_t)e02 & 0xFFFFF;
  regs.e12 = (uint32_t)e12 & 0xFFFFF;
  regs.guard = (uint32_t)guard;
  regs.conf_lo = (uint32_t)conf_lo;
  regs.conf_hi = (uint32_t)conf_hi;
  regs.radius2_lo = (uint32_t)((uint64_t)radius2 & 0xFFFFFFFFu);
  regs.radius2_hi = (uint32_t)(((uint64_t)radius2 >> 32) & 0xFF);
  eqr_disc_decode(&regs, &cal->model);
}

/* Region from the boundary signs, rows in order */
static int region(const int64_t *s, int64_t *margin) {
  int64_t m01 = s[0] < 0 ? -s[0] : s[0];
  int64_t m02 = s[1] < 0 ? -s[1] : s[1];
  int64_t m12 = s[2] < 0 ? -s[2] : s[2];
  if (s[0] < 0 && s[1] < 0) {
    *margin = m01 < m02 ? m01 : m02;
    return STATE_0;
  }
  if (s[0] >= 0 && s[2] < 0) {
    *margin = m01 < m12 ? m01 : m12;
    return STATE_1;
  }
  if (s[1] >= 0 && s[2] >= 0) {
    *margin = m02 < m12 ? m02 : m12;
    return STATE_LEAK;
  }
  *margin = 0;
  return STATE_NONE;
}

/* Fixed-point discriminator of a full result */
void integ_ref_discriminate(int tone, long long s_re, long long s_im, int *state, int *conf,
                            int *flags) {
  const struct unit_disc *cal = &unit_cal[tone & 7];
  int saturated = 0;

  /* Round and clip z */
  int64_t zr = spec_rnd(s_re, cal->shift);
  int64_t zi = spec_rnd(s_im, cal->shift);
  if (spec_sat(zr, 18) != zr || spec_sat(zi, 18) != zi) saturated = 1;
  zr = spec_sat(zr, 18);
  zi = spec_sat(zi, 18);

  /* Centre, rotate and scale */
  int64_t x = zr - cal->centre_i;
  int64_t y = zi - cal->centre_q;
  int64_t ur = spec_rnd(cal->rot_re * x - cal->rot_im * y, 14);
  int64_t vr = spec_rnd(cal->rot_re * y + cal->rot_im * x, 14);
  int64_t u = spec_sat(ur, 20);
  int64_t v = spec_sat(vr, 20);
  if (u != ur || v != vr) saturated = 1;

  /* Boundaries, state and margin */
  int64_t s[3];
  for (int m = 0; m < 3; m++) s[m] = spec_rnd(cal->a[m] * u + cal->b[m] * v, 15) + cal->e[m];
  int64_t margin;
  *state = region(s, &margin);

  if (*state == STATE_NONE)
    *conf = 0;
  else if (margin >= cal->conf_hi)
    *conf = 3;
  else if (margin >= cal->conf_lo)
    *conf = 2;
  else if (margin >= cal->guard)
    *conf = 1;
  else
    *conf = 0;

  *flags = 0;
  if (saturated) *flags |= FLAG_SATURATED;
  if ((uint64_t)(u * u + v * v) > cal->radius2) *flags |= FLAG_OUTLIER;
  if (*state == STATE_NONE || margin < cal->guard) *flags |= FLAG_GUARD;

  /* Second opinion from the model's fixed-point path */
  struct disc_out model;
  eqr_discriminate(&cal->model, s_re, s_im, &model);
  unsigned model_flags = model.fixed_flags & (FLAG_SATURATED | FLAG_OUTLIER | FLAG_GUARD);
  if (model.fixed_state != *state) disagree("state", model.fixed_state, *state);
  if (model.fixed_conf != *conf) disagree("confidence", model.fixed_conf, *conf);
  if ((int)model_flags != *flags) disagree("flags", (long long)model_flags, *flags);
}

/* End the run with the status of the checks */
void integ_ref_exit(int status) {
  fflush(stdout);
  fflush(stderr);
  exit(status);
}
