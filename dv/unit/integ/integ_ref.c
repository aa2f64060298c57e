/* Integrator unit reference arithmetic */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#ifndef EQR_MAX_WINDOW
#define EQR_MAX_WINDOW 256
#endif

#define TONES 8
#define Z_BITS 18
#define UV_BITS 20
#define ROUNDING_ALLOWANCE 6

/* Result states and flag bits */
#define STATE_0 0
#define STATE_1 1
#define STATE_LEAK 2
#define STATE_NONE 3
#define FLAG_SATURATED (1 << 3)
#define FLAG_OUTLIER (1 << 4)
#define FLAG_GUARD (1 << 5)

/* Discriminator calibration of one tone */
struct disc_cal {
  int shift;
  int64_t centre_i, centre_q;
  int64_t rot_re, rot_im;
  int64_t a[3], b[3], e[3];
  int64_t guard, conf_lo, conf_hi;
  uint64_t radius2;
};

static struct disc_cal tone_cal[TONES];

static int log2_window(void) {
  int bits = 0;
  while ((1 << bits) < EQR_MAX_WINDOW) bits++;
  return bits;
}

/* Round half up of x / 2^s, exact for every shift up to 63 */
static int64_t rnd(int64_t x, int s) {
  if (s <= 0) return x;
  __int128 sum = (__int128)x + ((__int128)1 << (s - 1));
  return (int64_t)(sum >> s);
}

static int64_t sat(int64_t x, int w) {
  int64_t hi = ((int64_t)1 << (w - 1)) - 1;
  int64_t lo = -((int64_t)1 << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

static int64_t magnitude(int64_t x) { return x < 0 ? -x : x; }

static int64_t smaller(int64_t a, int64_t b) { return a < b ? a : b; }

/* Accumulator width and output shift as the interface gives them */
int integ_ref_acc_w(void) { return 36 + log2_window(); }

int integ_ref_out_shift(void) { return log2_window() + 18; }

/* S += w D, complex product without conjugate */
void integ_ref_mac(long long *s_re, long long *s_im, int w_re, int w_im, int d_re, int d_im) {
  *s_re += (int64_t)w_re * d_re - (int64_t)w_im * d_im;
  *s_im += (int64_t)w_re * d_im + (int64_t)w_im * d_re;
}

/* Integrated IQ of one component */
long long integ_ref_round(long long s) { return rnd(s, integ_ref_out_shift()); }

/* Early compare: 1 or 0 when decided, -1 otherwise */
int integ_ref_early(long long s_re, int lo, int hi, int thr_shift) {
  __int128 scale = (__int128)1 << thr_shift;
  if ((__int128)s_re >= (__int128)hi * scale) return 1;
  if ((__int128)s_re <= (__int128)lo * scale) return 0;
  return -1;
}

void integ_ref_set_disc(int tone, int shift, int centre_i, int centre_q, int rot_re, int rot_im,
                        int a01, int b01, int e01, int a02, int b02, int e02, int a12, int b12,
                        int e12, int guard, int conf_lo, int conf_hi, long long radius2) {
  struct disc_cal *cal = &tone_cal[tone % TONES];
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
}

/* Region by the first matching row, with its margin */
static int region(const int64_t *s, int64_t *margin) {
  if (s[0] < 0 && s[1] < 0) {
    *margin = smaller(magnitude(s[0]), magnitude(s[1]));
    return STATE_0;
  }
  if (s[0] >= 0 && s[2] < 0) {
    *margin = smaller(magnitude(s[0]), magnitude(s[2]));
    return STATE_1;
  }
  if (s[1] >= 0 && s[2] >= 0) {
    *margin = smaller(magnitude(s[1]), magnitude(s[2]));
    return STATE_LEAK;
  }
  *margin = 0;
  return STATE_NONE;
}

/* Discriminate a full result from its sum S */
void integ_ref_discriminate(int tone, long long s_re, long long s_im, int *state, int *conf,
                            int *flags) {
  const struct disc_cal *cal = &tone_cal[tone % TONES];
  int saturated = 0;

  /* Round and clip z */
  int64_t zr = rnd(s_re, cal->shift);
  int64_t zi = rnd(s_im, cal->shift);
  if (sat(zr, Z_BITS) != zr || sat(zi, Z_BITS) != zi) saturated = 1;
  zr = sat(zr, Z_BITS);
  zi = sat(zi, Z_BITS);

  /* Centre, rotate and scale */
  int64_t x = zr - cal->centre_i;
  int64_t y = zi - cal->centre_q;
  int64_t ur = rnd(cal->rot_re * x - cal->rot_im * y, 14);
  int64_t vr = rnd(cal->rot_re * y + cal->rot_im * x, 14);
  int64_t u = sat(ur, UV_BITS);
  int64_t v = sat(vr, UV_BITS);
  if (u != ur || v != vr) saturated = 1;

  /* Boundaries, state and margin */
  int64_t s[3];
  for (int m = 0; m < 3; m++) s[m] = rnd(cal->a[m] * u + cal->b[m] * v, 15) + cal->e[m];
  int64_t margin;
  *state = region(s, &margin);
  int guarded = *state == STATE_NONE || margin < cal->guard + ROUNDING_ALLOWANCE;

  if (guarded)
    *conf = 0;
  else if (margin >= cal->conf_hi)
    *conf = 3;
  else if (margin >= cal->conf_lo)
    *conf = 2;
  else
    *conf = 1;

  *flags = 0;
  if (saturated) *flags |= FLAG_SATURATED;
  if ((uint64_t)(u * u + v * v) > cal->radius2) *flags |= FLAG_OUTLIER;
  if (guarded) *flags |= FLAG_GUARD;
}

/* End the run with the status of the checks */
void integ_ref_exit(int status) {
  fflush(stdout);
  fflush(stderr);
  exit(status);
}
