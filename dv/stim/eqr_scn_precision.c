/* Eder-QRS datapath precision scenarios */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define PRECISION_LIMIT 2
#define RESOLUTION_MIN 8
#define MAX_SHOTS 64
#define IQ_SHIFT (18 + log2_int(EQR_MAX_WINDOW))
#define BAND_EDGE 0x80000000u
#define BAND_EDGE_AMPLITUDE 2000.0
#define BAND_EDGE_PHASE 0.3

/* Phase offsets: 45 degrees, points across bin 128, bin edges and odd words */
static const uint32_t phases[] = {
    0x00000000u, 0x20000000u, 0x20100000u, 0x20200000u, 0x20300000u, 0x203FFF80u,
    0x20000080u, 0x1FFFFFFFu, 0x00000080u, 0x3FFFFFFFu, 0x40000000u, 0x60000000u,
    0xA0000000u, 0xE0000000u, 0x0AAAAAAAu, 0x12345678u, 0x5A5A5A5Au, 0x7FFFFF80u,
    0x80000000u, 0x9E3779B9u, 0xC0000001u, 0xF0000000u, 0x00400000u, 0x3FC00000u,
};

#define PHASE_COUNT ((int)(sizeof phases / sizeof phases[0]))

/* Full-scale complex weights, |re| + |im| up to 2^16 */
static const int32_t weights[][2] = {
    {-32768, -32768}, {32767, -32768}, {-32768, 32767}, {32767, 32767},
    {32767, 0},       {0, -32768},     {-32768, 0},     {23170, -23170},
};

#define WEIGHT_COUNT ((int)(sizeof weights / sizeof weights[0]))

/* Front calibration of a shot group */
struct front {
  int dc_i, dc_q;
  int m00, m01, m10, m11;
  int clips;
};

/* What one shot was run with */
struct shot_plan {
  const struct front *front;
  uint32_t freq;
  uint32_t phase[EQR_STIM_TONES];
};

static struct shot_plan plan[MAX_SHOTS];
static int planned_shots;
static int scenario_tones;
static int raw_i, raw_q;
static int resolution_check;
static int real_weight_only;

static uint32_t pair16(int32_t low, int32_t high) {
  return ((uint32_t)low & 0xFFFFu) | ((uint32_t)high & 0xFFFFu) << 16;
}

/* Constant converter output: no tone, no noise, the feedline DC is the sample */
static void constant_stim(int tones, int value_i, int value_q) {
  default_stim(tones, EQR_MAX_WINDOW);
  for (int tone = 0; tone < EQR_STIM_TONES; tone++) stim.amplitude[tone] = 0.0;
  stim.noise_sigma = 0.0;
  stim.dc_i = value_i;
  stim.dc_q = value_q;
  stim.p_excited = 0.0;
  stim.p_leak = 0.0;
  stim.p_decay = 0.0;
  raw_i = value_i;
  raw_q = value_q;
}

static void swap_in(void) {
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

static void write_front_cal(const struct front *entry) {
  write_reg(EQR_DC, ((uint32_t)entry->dc_i & 0xFFFu) | ((uint32_t)entry->dc_q & 0xFFFu) << 16);
  write_reg(EQR_IQ_M0, pair16(entry->m00, entry->m01));
  write_reg(EQR_IQ_M1, pair16(entry->m10, entry->m11));
}

/* Discriminator that never clips: z carries the sum at the IQ scale, identity rotation */
static void write_tone(int tone, uint32_t freq, uint32_t phase, const int32_t *weight) {
  write_reg(EQR_NCO_FREQ(tone), freq);
  write_reg(EQR_NCO_PHASE(tone), phase);
  write_reg(EQR_INTEG(tone), 1u << EQR_INTEG_MIN_LENGTH_SHIFT);
  write_reg(EQR_DISC_SHIFT(tone), (uint32_t)IQ_SHIFT);
  write_reg(EQR_CENTRE_I(tone), 0);
  write_reg(EQR_CENTRE_Q(tone), 0);
  write_reg(EQR_ROT(tone), pair16(16384, 0));
  write_reg(EQR_B01(tone), pair16(32767, 0));
  write_reg(EQR_E01(tone), 0);
  write_reg(EQR_B02(tone), pair16(0, 32767));
  write_reg(EQR_E02(tone), 0);
  write_reg(EQR_B12(tone), pair16(0, 32767));
  write_reg(EQR_E12(tone), 0);
  write_reg(EQR_GUARD(tone), 0);
  write_reg(EQR_CONF_LO(tone), 1000);
  write_reg(EQR_CONF_HI(tone), 10000);
  write_reg(EQR_RADIUS2_LO(tone), 0xFFFFFFFFu);
  write_reg(EQR_RADIUS2_HI(tone), 0xFFu);
  uint64_t word = (uint64_t)(uint16_t)weight[0] | (uint64_t)(uint16_t)weight[1] << 16;
  for (int index = 0; index < EQR_MAX_WINDOW; index++) write_word(EQR_KERNEL(tone, index), word);
}

static const int32_t real_weight[2] = {32767, 0};

static const int32_t *weight_of(int tone) { return real_weight_only ? real_weight : weights[tone % WEIGHT_COUNT]; }

/* Load every tone and the one-shot program */
static void load_tones(int tones, uint32_t freq) {
  struct profile shape = {tones, EQR_MAX_WINDOW, 0, 0, 1, 0};
  note("loading full-scale weights over a full window");
  write_reg(EQR_DELAY, (uint32_t)stim.delay_cycles | (uint32_t)stim.delay_samples << 8);
  for (int tone = 0; tone < tones; tone++) write_tone(tone, freq, 0, weight_of(tone));
  backpressure_program(&shape, 1, EQR_MAX_WINDOW + 16);
}

/* Run one shot per group of phases, each tone at its own phase */
static void run_phases(int tones, uint32_t freq, const struct front *entry, const uint32_t *list, int count) {
  for (int first = 0; first < count; first += tones) {
    if (planned_shots >= MAX_SHOTS) {
      checkf(0, "more than %d shots planned", MAX_SHOTS);
      return;
    }
    struct shot_plan *shot = &plan[planned_shots++];
    shot->front = entry;
    shot->freq = freq;
    write_front_cal(entry);
    for (int tone = 0; tone < tones; tone++) {
      shot->phase[tone] = list[(first + tone) % count];
      write_reg(EQR_NCO_PHASE(tone), shot->phase[tone]);
    }
    swap_in();
    run_to_halt(20 * EQR_MAX_WINDOW, EQR_STATE_HALTED);
    drain(20000);
  }
}

static void begin(int tones) {
  planned_shots = 0;
  scenario_tones = tones;
  resolution_check = 0;
  real_weight_only = 0;
}

static void finish_plan(void) { expected_records = planned_shots * scenario_tones; }

/* Ideal corrected sample in ADC LSB, from the raw constant */
static void corrected(const struct front *entry, double *value_i, double *value_q) {
  double xi = raw_i - entry->dc_i;
  double xq = raw_q - entry->dc_q;
  *value_i = (entry->m00 * xi + entry->m01 * xq) / 16384.0;
  *value_q = (entry->m10 * xi + entry->m11 * xq) / 16384.0;
}

/*
 * Ideal IQ of a full window under a constant weight. A constant sample at F = 0, or a band-edge
 * tone at F = 2^31, mixes to the same value on every sample, so IQ = 4 * 16 * w * x * e^(-j P) / 2^18.
 */
static void ideal_iq(const struct shot_plan *shot, int tone, double *iq_i, double *iq_q) {
  double x_i, x_q;
  if (shot->freq == BAND_EDGE) {
    x_i = (double)lround(BAND_EDGE_AMPLITUDE * cos(BAND_EDGE_PHASE));
    x_q = (double)lround(BAND_EDGE_AMPLITUDE * sin(BAND_EDGE_PHASE));
  } else {
    corrected(shot->front, &x_i, &x_q);
  }
  double angle = 2.0 * M_PI * ldexp((double)shot->phase[tone], -32);
  double mix_i = x_i * cos(angle) + x_q * sin(angle);
  double mix_q = x_q * cos(angle) - x_i * sin(angle);
  const int32_t *weight = weight_of(tone);
  double scale = 64.0 / 262144.0;
  *iq_i = scale * (weight[0] * mix_i - weight[1] * mix_q);
  *iq_q = scale * (weight[0] * mix_q + weight[1] * mix_i);
}

/* Every record against the closed form, the model's ideal and the bound */
static void finish_precision(void) {
  const unsigned exempt = EQR_FLAG_OVERRANGE | EQR_FLAG_SATURATED | EQR_FLAG_TIMEBASE;
  int checked = 0;
  int excluded = 0;
  double largest = 0.0;
  double largest_unrounded = 0.0;

  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *entry = seen_record_at(index);
    unsigned shot = REC_SHOT(entry->beat0);
    int tone = REC_TONE(entry->beat0);
    unsigned flags = REC_FLAGS(entry->beat0);
    if ((int)shot >= planned_shots || tone >= scenario_tones) {
      checkf(0, "record of shot %u tone %d outside the plan", shot, tone);
      continue;
    }
    const struct shot_plan *settings = &plan[shot];

    if (settings->front->clips) {
      checkf(flags & EQR_FLAG_OVERRANGE, "shot %u tone %d: corrected sample clips, OVERRANGE expected", shot, tone);
      excluded += (flags & exempt) != 0;
      continue;
    }
    checkf(!(flags & exempt), "shot %u tone %d: flags 0x%03x, none of OVERRANGE, SATURATED, TIMEBASE expected", shot,
           tone, flags);
    checkf(entry->ideal_kind == EQR_IDEAL_KNOWN, "shot %u tone %d: model gives the ideal IQ", shot, tone);

    double iq_i, iq_q;
    ideal_iq(settings, tone, &iq_i, &iq_q);
    checkf(fabs(iq_i - entry->ideal_i) < 1e-6 && fabs(iq_q - entry->ideal_q) < 1e-6,
           "shot %u tone %d: model ideal (%.4f, %.4f), closed form (%.4f, %.4f)", shot, tone, entry->ideal_i,
           entry->ideal_q, iq_i, iq_q);

    double seen_i = REC_I(entry->beat1);
    double seen_q = REC_Q(entry->beat1);
    double deviation = fmax(fabs(seen_i - floor(iq_i + 0.5)), fabs(seen_q - floor(iq_q + 0.5)));
    double unrounded = fmax(fabs(seen_i - iq_i), fabs(seen_q - iq_q));
    checkf(deviation <= PRECISION_LIMIT, "shot %u tone %d phase 0x%08x: IQ (%.0f, %.0f), ideal (%.3f, %.3f)", shot,
           tone, settings->phase[tone], seen_i, seen_q, iq_i, iq_q);
    if (resolution_check)
      checkf(seen_i >= RESOLUTION_MIN, "shot %u tone %d: one ADC LSB reads %.0f LSB, at least %d expected", shot,
             tone, seen_i, RESOLUTION_MIN);
    largest = fmax(largest, deviation);
    largest_unrounded = fmax(largest_unrounded, unrounded);
    checked++;
  }

  report("largest deviation from the ideal result %.0f LSB (%.3f unrounded) over %d records, %d flagged and excluded",
         largest, largest_unrounded, checked, excluded);
  int clipping = 0;
  for (int shot = 0; shot < planned_shots; shot++) clipping += plan[shot].front->clips;
  checkf(checked == (planned_shots - clipping) * scenario_tones, "%d records checked against the ideal, expected %d",
         checked, (planned_shots - clipping) * scenario_tones);
  checkf(excluded == clipping * scenario_tones, "%d clipping records excluded, expected %d", excluded,
         clipping * scenario_tones);
}

/* Identity, and a gain of 32752 / 16384 that puts I' and Q' at 65472 */
static const struct front identity_front = {0, 0, 16384, 0, 0, 16384, 0};
static const struct front gain_front = {0, 0, 32752, 0, 0, 32752, 0};

static void build_precision_phase(void) {
  int tones = EQR_NUM_TONES;
  begin(tones);
  constant_stim(tones, 2047, 2047);
  load_tones(tones, 0);
  note("constant (2047, 2047) at F = 0, identity correction, phase sweep");
  run_phases(tones, 0, &identity_front, phases, PHASE_COUNT);
  note("constant (2047, 2047) at F = 0, correction gain near 2, phase sweep");
  run_phases(tones, 0, &gain_front, phases, PHASE_COUNT);
  finish_plan();
}

/* Tone at 160 MHz on the converter, mixed down by an NCO at F = 2^31 */
static void build_precision_band_edge(void) {
  int tones = EQR_NUM_TONES;
  begin(tones);
  constant_stim(tones, 0, 0);
  stim.freq[0] = BAND_EDGE;
  stim.amplitude[0] = BAND_EDGE_AMPLITUDE;
  stim.phase[0] = BAND_EDGE_PHASE;
  load_tones(tones, BAND_EDGE);
  note("band-edge tone of amplitude 2000 at F = 2^31, phase sweep");
  run_phases(tones, BAND_EDGE, &identity_front, phases, PHASE_COUNT);
  finish_plan();
}

/*
 * Raw (2047, -2048) with DC (-2048, 952) gives xi = 4095, xq = -3000. The first matrix makes
 * I' = rnd(16387 * 4095 + 3000, 10) = 65535 and Q' = rnd(-16388 * 4095, 10) = -65536, both at the
 * clip limit. The second makes I' = rnd(16388 * 4095, 10) = 65536, one step beyond it.
 */
static const struct front inside_front = {-2048, 952, 16387, -1, -16388, 0, 0};
static const struct front outside_front = {-2048, 952, 16388, 0, -16388, 0, 1};

static const uint32_t clip_phases[] = {
    0x00000000u, 0x20000000u, 0x20200000u, 0x60000000u, 0xA0000000u, 0xE0000000u, 0x12345678u, 0x3FFFFFFFu,
};

static void build_precision_clip(void) {
  int tones = EQR_NUM_TONES;
  int count = (int)(sizeof clip_phases / sizeof clip_phases[0]);
  begin(tones);
  constant_stim(tones, 2047, -2048);
  load_tones(tones, 0);
  note("I' = 65535 and Q' = -65536, the largest corrected sample");
  run_phases(tones, 0, &inside_front, clip_phases, count);
  note("I' = 65536, one step beyond the clip");
  run_phases(tones, 0, &outside_front, clip_phases, 1);
  expect_reg(EQR_ERR(EQR_ERR_OVERRANGE), 1, 0xFFFFFFFFu);
  finish_plan();
}

/* One ADC LSB on I, F = 0, P = 0, w = 32767 over MAX_WINDOW cycles */
static const uint32_t zero_phase[] = {0};

static void build_precision_resolution(void) {
  int tones = EQR_NUM_TONES;
  begin(tones);
  real_weight_only = 1;
  resolution_check = 1;
  constant_stim(tones, 1, 0);
  load_tones(tones, 0);
  note("one ADC LSB on I under a full-scale real weight");
  run_phases(tones, 0, &identity_front, zero_phase, 1);
  finish_plan();
}

const struct scenario eqr_precision_scenarios[] = {
    {"precision_phase", build_precision_phase, finish_precision},
    {"precision_band_edge", build_precision_band_edge, finish_precision},
    {"precision_clip", build_precision_clip, finish_precision},
    {"precision_resolution", build_precision_resolution, finish_precision},
};

const int eqr_precision_scenario_count = (int)(sizeof eqr_precision_scenarios / sizeof eqr_precision_scenarios[0]);
