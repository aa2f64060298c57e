/* Eder-QRS guard band at its extremes */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define LEVEL_LENGTH 32
#define LEVEL_PERIOD 48
#define LEVEL_SHOTS 40
#define WIDE_SHOTS 200
#define SHOT_LIMIT 16384
#define LEVEL_NOISE 0.3
#define LEVEL_FAR 500
#define LEVEL_ALLOWANCE 6
#define FIELD_TOP 0x1FFFFF
#define OFFSET_MIN (-524288)
#define OFFSET_MAX 524287
#define CENTRE_MIN (-131072)
#define NORMAL_45 23170
#define NORMAL_MAX 32767
#define NORMAL_MIN (-32768)
#define THRESHOLD_ROOM 16000.0
#define OUTCOME_MIN 10

/* From the reference model */
void eqr_nco(uint32_t phi, int *sin_out, int *cos_out);
int eqr_model_margin(int index, unsigned *shot, int *tone, int64_t *margin, unsigned *boundaries);

/* Outcomes that a phase must reach, by the model's prediction */
enum {
  OUT_GUARD,
  OUT_OPEN,
  OUT_CONF1,
  OUT_CONF2,
  OUT_CONF3,
  OUT_EARLY,
  OUT_BELOW,
  OUT_AT,
  OUT_ABOVE,
  OUT_S01,
  OUT_S02,
  OUT_S12,
  OUT_LO_BELOW,
  OUT_LO,
  OUT_HI_BELOW,
  OUT_HI,
  OUT_WRAP,
  OUTCOMES
};

#define REACH(outcome) (1 << (outcome))
#define REACH_GUARD REACH(OUT_GUARD)
#define REACH_OPEN REACH(OUT_OPEN)
#define REACH_CONF1 REACH(OUT_CONF1)
#define REACH_CONF2 REACH(OUT_CONF2)
#define REACH_CONF3 REACH(OUT_CONF3)
#define REACH_EARLY REACH(OUT_EARLY)
#define REACH_EDGE \
  (REACH(OUT_BELOW) | REACH(OUT_AT) | REACH(OUT_ABOVE) | REACH(OUT_S01) | REACH(OUT_S02) | REACH(OUT_S12))
#define REACH_LEVELS (REACH(OUT_LO_BELOW) | REACH(OUT_LO) | REACH(OUT_HI_BELOW) | REACH(OUT_HI))
#define REACH_WRAP REACH(OUT_WRAP)
#define PHASES_MAX 32

static const char *const outcome_names[OUTCOMES] = {
    "GUARD",
    "no GUARD",
    "code 1",
    "code 2",
    "code 3",
    "EARLY",
    "margin guard + 5",
    "margin guard + 6",
    "margin guard + 7",
    "s01 at guard + 5 to 7",
    "s02 at guard + 5 to 7",
    "s12 at guard + 5 to 7",
    "no GUARD at conf_lo - 1",
    "no GUARD at conf_lo",
    "no GUARD at conf_hi - 1",
    "no GUARD at conf_hi",
    "margin at or above (guard + 6) mod 2^21",
};

/* Where a tone's results sit in one phase */
enum { PLACE_SMALL, PLACE_HALF, PLACE_WIDE };

struct level_phase {
  int guard, conf_lo, conf_hi;
  int early;
  int place;
  int margin;
  int reach;
};

struct level_tone {
  uint32_t phase;
  int32_t weight_re, weight_im;
  int64_t sum_re, sum_im;
  int64_t z_re, z_im;
  int32_t centre_i, centre_q;
  int64_t uv_sum;
  int thr_shift;
  int32_t threshold;
};

static struct level_tone level_tones[EQR_STIM_TONES];
static const struct level_phase *level_phases;
static int level_phase_count;
static int level_tone_count;
static int level_rounds;
static int level_shots;
static int level_shift;
static int level_wide;

static uint32_t level_pair(int32_t low, int32_t high) {
  return ((uint32_t)low & 0xFFFFu) | ((uint32_t)high & 0xFFFFu) << 16;
}

static int64_t level_round(int64_t value, int shift) {
  return shift ? (value + ((int64_t)1 << (shift - 1))) >> shift : value;
}

/* Lane sum of one cycle at F = 0 for a constant corrected sample, as the demodulator rounds it */
static void level_lane_sum(uint32_t phase, int raw_i, int raw_q, int64_t *d_re, int64_t *d_im) {
  int sin_v, cos_v;
  eqr_nco(phase, &sin_v, &cos_v);
  int64_t corrected_i = 16 * raw_i;
  int64_t corrected_q = 16 * raw_q;
  *d_re = level_round(4 * (corrected_i * cos_v + corrected_q * sin_v), 19);
  *d_im = level_round(4 * (corrected_q * cos_v - corrected_i * sin_v), 19);
}

/* Steer each tone's weight so that its noise-free z has the wanted angle and size */
static void level_tone_setup(int tone, int raw_i, int raw_q, double angle, double z_size) {
  struct level_tone *entry = &level_tones[tone];
  int64_t d_re, d_im;
  entry->phase = 0x0A3D70A4u * (uint32_t)(tone + 1);
  level_lane_sum(entry->phase, raw_i, raw_q, &d_re, &d_im);

  /* Pick the weight from the lane sum and the output shift */
  double size = z_size * ldexp(1.0, level_shift) / (LEVEL_LENGTH * hypot((double)d_re, (double)d_im));
  double turn = angle - atan2((double)d_im, (double)d_re);
  entry->weight_re = clamp16(size * cos(turn));
  entry->weight_im = clamp16(size * sin(turn));
  int64_t step_re = entry->weight_re * d_re - entry->weight_im * d_im;
  int64_t step_im = entry->weight_re * d_im + entry->weight_im * d_re;
  entry->sum_re = LEVEL_LENGTH * step_re;
  entry->sum_im = LEVEL_LENGTH * step_im;
  entry->z_re = level_round(entry->sum_re, level_shift);
  entry->z_im = level_round(entry->sum_im, level_shift);

  /* Centre on z, or at the far 18-bit corner for the wide margins */
  entry->centre_i = level_wide ? CENTRE_MIN : (int32_t)entry->z_re;
  entry->centre_q = level_wide ? CENTRE_MIN : (int32_t)entry->z_im;
  int64_t u = level_wide ? level_round(NORMAL_MAX * (entry->z_re - entry->centre_i), 14) : 0;
  int64_t v = level_wide ? level_round(NORMAL_MAX * (entry->z_im - entry->centre_q), 14) : 0;
  entry->uv_sum = u + v;

  /* Put the early threshold of the second-last cycle on the noise-free sum there */
  double early_sum = (double)((LEVEL_LENGTH - 1) * step_re);
  entry->thr_shift = 0;
  while (fabs(early_sum) > THRESHOLD_ROOM * ldexp(1.0, entry->thr_shift)) entry->thr_shift++;
  entry->threshold = (int32_t)lround(ldexp(early_sum, -entry->thr_shift));
}

/* Offsets and normals that place a tone's results in one phase, by the tone's turn in the phase */
static void level_place(const struct level_phase *phase, int index, int tone, int turn) {
  const struct level_tone *setting = &level_tones[tone];
  int margin = phase->margin + (turn % 4) * 3 - 3;
  uint32_t b01 = level_pair(NORMAL_45, NORMAL_45);
  uint32_t b02 = level_pair(-NORMAL_45, NORMAL_45);
  uint32_t b12 = level_pair(NORMAL_45, -NORMAL_45);
  int32_t e01, e02, e12;

  if (phase->place == PLACE_WIDE && turn % 2 == 0) {
    /* State 0 on s01 = s02 = e - (u + v) */
    b01 = level_pair(NORMAL_MIN, NORMAL_MIN);
    b02 = b01;
    b12 = 0;
    e01 = (int32_t)(setting->uv_sum - margin);
    e02 = e01;
    e12 = 0;
  } else if (phase->place == PLACE_WIDE) {
    /* Leakage on s02 = s12, just below u + v plus the offset */
    int64_t scaled = level_round(NORMAL_MAX * setting->uv_sum, 15);
    b01 = 0;
    b02 = level_pair(NORMAL_MAX, NORMAL_MAX);
    b12 = b02;
    e01 = 0;
    e02 = (int32_t)(margin - scaled);
    e12 = e02;
  } else if (phase->place == PLACE_HALF && turn % 2 == 0) {
    /* State 0 near 2^19 */
    e01 = OFFSET_MIN;
    e02 = OFFSET_MIN;
    e12 = OFFSET_MIN;
  } else if (phase->place == PLACE_HALF) {
    /* Leakage near 2^19 */
    e01 = 0;
    e02 = OFFSET_MAX;
    e12 = OFFSET_MAX;
  } else if (turn % 3 == 0) {
    /* State 0, 1 or leakage at the margin, the other boundaries far off */
    e01 = -margin;
    e02 = -LEVEL_FAR;
    e12 = -LEVEL_FAR;
  } else if (turn % 3 == 1) {
    e01 = LEVEL_FAR;
    e02 = -LEVEL_FAR;
    e12 = -margin;
  } else {
    e01 = -LEVEL_FAR;
    e02 = margin;
    e12 = LEVEL_FAR;
  }
  checkf(e01 >= OFFSET_MIN && e01 <= OFFSET_MAX && e02 >= OFFSET_MIN && e02 <= OFFSET_MAX,
         "phase %d tone %d: offsets %d and %d fit 20 bits", index, tone, e01, e02);

  write_reg(EQR_B01(tone), b01);
  write_reg(EQR_B02(tone), b02);
  write_reg(EQR_B12(tone), b12);
  write_reg(EQR_E01(tone), (uint32_t)e01 & 0xFFFFFu);
  write_reg(EQR_E02(tone), (uint32_t)e02 & 0xFFFFFu);
  write_reg(EQR_E12(tone), (uint32_t)e12 & 0xFFFFFu);
}

/* Early decision only on the second-last cycle, on even tones in early phases */
static uint32_t level_integ(int tone, int early) {
  uint32_t value = (uint32_t)(LEVEL_LENGTH - 1) << EQR_INTEG_MIN_LENGTH_SHIFT |
                   (uint32_t)level_tones[tone].thr_shift << EQR_INTEG_THR_SHIFT_SHIFT;
  return early && tone % 2 == 0 ? value | EQR_INTEG_EARLY_EN : value;
}

/* Kernel word, whose second-last cycle decides 1 on tones 0 and 4 and 0 on tones 2 and 6 in about half the shots */
static uint64_t level_kernel(int tone, int index) {
  const struct level_tone *setting = &level_tones[tone];
  int32_t low = NORMAL_MIN, high = NORMAL_MAX;
  if (index == LEVEL_LENGTH - 2 && tone % 4 == 0) high = setting->threshold;
  if (index == LEVEL_LENGTH - 2 && tone % 4 == 2) low = setting->threshold;
  return (uint64_t)(uint16_t)setting->weight_re | (uint64_t)(uint16_t)setting->weight_im << 16 |
         (uint64_t)(uint16_t)low << 32 | (uint64_t)(uint16_t)high << 48;
}

static void level_swap(void) {
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

/* Constant input with a little noise at F = 0, so that every s sits near its offset */
static void level_build(const struct level_phase *phases, int count, int shots, int raw_i, int raw_q, int shift,
                        int wide) {
  int tones = EQR_NUM_TONES;
  int rounds = (EQR_STIM_TONES + tones - 1) / tones;
  struct profile shape = {tones, LEVEL_LENGTH, 0, 0, 1, 0};
  checkf(count <= PHASES_MAX && count * rounds * shots <= SHOT_LIMIT, "%d phases of %d rounds of %d shots, at most %d",
         count, rounds, shots, SHOT_LIMIT);
  level_phases = phases;
  level_phase_count = count < PHASES_MAX ? count : PHASES_MAX;
  level_tone_count = tones;
  level_rounds = rounds;
  level_shots = shots;
  level_shift = shift;
  level_wide = wide;

  /* Set the converter to a constant with sub-LSB noise */
  default_stim(tones, LEVEL_LENGTH);
  for (int tone = 0; tone < EQR_STIM_TONES; tone++) stim.amplitude[tone] = 0.0;
  stim.noise_sigma = LEVEL_NOISE;
  stim.dc_i = raw_i;
  stim.dc_q = raw_q;
  stim.p_excited = 0.0;
  stim.p_leak = 0.0;
  stim.p_decay = 0.0;

  /* Steer every tone, then load its fixed settings and kernel */
  double z_size = wide ? 181000.0 : 92000.0;
  for (int tone = 0; tone < tones; tone++)
    level_tone_setup(tone, raw_i, raw_q, wide ? M_PI / 4.0 : 0.3 + 0.7 * tone, z_size);
  note("loading the constant-input calibration");
  write_reg(EQR_DELAY, (uint32_t)stim.delay_cycles | (uint32_t)stim.delay_samples << 8);
  write_reg(EQR_DC, 0);
  write_reg(EQR_IQ_M0, level_pair(16384, 0));
  write_reg(EQR_IQ_M1, level_pair(0, 16384));
  for (int tone = 0; tone < tones; tone++) {
    const struct level_tone *entry = &level_tones[tone];
    write_reg(EQR_NCO_FREQ(tone), 0);
    write_reg(EQR_NCO_PHASE(tone), entry->phase);
    write_reg(EQR_DISC_SHIFT(tone), (uint32_t)shift);
    write_reg(EQR_CENTRE_I(tone), (uint32_t)entry->centre_i & 0x3FFFFu);
    write_reg(EQR_CENTRE_Q(tone), (uint32_t)entry->centre_q & 0x3FFFFu);
    write_reg(EQR_ROT(tone), wide ? level_pair(NORMAL_MAX, 0) : level_pair(16384, 0));
    write_reg(EQR_RADIUS2_LO(tone), 0xFFFFFFFFu);
    write_reg(EQR_RADIUS2_HI(tone), 0xFFu);
    for (int index = 0; index < LEVEL_LENGTH; index++) write_word(EQR_KERNEL(tone, index), level_kernel(tone, index));
  }
  backpressure_program(&shape, shots, LEVEL_PERIOD);

  /* Run each phase with its levels on every tone, in enough rounds to take eight turns. A first phase at guard 0
     leaves GUARD at its reset value. */
  for (int index = 0; index < count; index++) {
    const struct level_phase *phase = &phases[index];
    for (int round = 0; round < rounds; round++) {
      for (int tone = 0; tone < tones; tone++) {
        level_place(phase, index, tone, index + tone + round * tones);
        write_reg(EQR_INTEG(tone), level_integ(tone, phase->early));
        if (index > 0 || round > 0 || phase->guard != 0) write_reg(EQR_GUARD(tone), (uint32_t)phase->guard);
        write_reg(EQR_CONF_LO(tone), (uint32_t)phase->conf_lo);
        write_reg(EQR_CONF_HI(tone), (uint32_t)phase->conf_hi);
      }
      expect_reg(EQR_GUARD(tones - 1), (uint32_t)phase->guard, 0xFFFFFFFFu);
      level_swap();
      run_to_halt(shots * LEVEL_PERIOD + 4000, EQR_STATE_HALTED);
      drain(4000);
    }
  }
  expected_records = count * rounds * shots * tones;
  cycle_limit = count * rounds * (shots * LEVEL_PERIOD + 8000) + 400000;
}

/* Index the model margins of the full results by shot and tone */
static int64_t level_margin[SHOT_LIMIT][EQR_STIM_TONES];
static unsigned level_boundaries[SHOT_LIMIT][EQR_STIM_TONES];
static int level_logged[SHOT_LIMIT][EQR_STIM_TONES];

static void level_margins(void) {
  unsigned shot, boundaries;
  int tone;
  int64_t margin;
  long outside = 0, twice = 0;
  memset(level_logged, 0, sizeof level_logged);
  for (int index = 0; eqr_model_margin(index, &shot, &tone, &margin, &boundaries); index++) {
    if ((int)shot >= level_phase_count * level_rounds * level_shots || (int)shot >= SHOT_LIMIT || tone < 0 ||
        tone >= level_tone_count) {
      outside++;
      continue;
    }
    twice += level_logged[shot][tone];
    level_logged[shot][tone] = 1;
    level_margin[shot][tone] = margin;
    level_boundaries[shot][tone] = boundaries;
  }
  checkf(outside == 0 && twice == 0, "model margins: %ld outside the plan and %ld logged twice", outside, twice);
}

/* Compare every record with the model and count what each phase reached */
static void level_finish(void) {
  static const uint64_t followed = 3ull << EQR_REC_STATE_SHIFT | 3ull << EQR_REC_CONF_SHIFT |
                                   (uint64_t)(EQR_FLAG_GUARD | EQR_FLAG_EARLY) << EQR_REC_FLAGS_SHIFT;
  static long phase_reached[PHASES_MAX][OUTCOMES];
  long reached[OUTCOMES] = {0};
  long exact_differs = 0, guard_missing = 0, guard_extra = 0, conf_differs = 0, state_differs = 0;
  long unchecked = 0, full = 0, early = 0, open = 0, clipped = 0, top_open = 0, unlogged = 0;

  memset(phase_reached, 0, sizeof phase_reached);
  level_margins();
  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *record = seen_record_at(index);
    unsigned shot = REC_SHOT(record->beat0);
    int tone = REC_TONE(record->beat0);
    int phase = (int)shot / (level_rounds * level_shots);
    if (phase >= level_phase_count || (int)shot >= SHOT_LIMIT || tone >= level_tone_count) {
      checkf(0, "record of shot %u tone %d outside the plan", shot, tone);
      continue;
    }
    const struct level_phase *entry = &level_phases[phase];
    unsigned seen_flags = REC_FLAGS(record->beat0);
    unsigned model_flags = REC_FLAGS(record->expect0);
    int seen_state = REC_STATE(record->beat0);
    int model_state = REC_STATE(record->expect0);
    int model_conf = REC_CONF(record->expect0);
    if ((record->mask0 & followed) != followed) unchecked++;
    conf_differs += REC_CONF(record->beat0) != model_conf;
    state_differs += seen_state != model_state;

    /* Tally the model's outcome */
    int outcome[OUTCOMES] = {0};
    int guarded = (model_flags & EQR_FLAG_GUARD) != 0;
    if (model_flags & EQR_FLAG_EARLY) {
      early++;
      outcome[OUT_EARLY] = 1;
    } else {
      full++;
      outcome[OUT_GUARD] = guarded;
      outcome[OUT_OPEN] = !guarded;
      if (!guarded) outcome[OUT_CONF1 + model_conf - 1] = 1;
    }

    /* Place the model's margin against guard + 6 and the confidence levels */
    if (!(model_flags & EQR_FLAG_EARLY) && !level_logged[shot][tone]) unlogged++;
    if (!(model_flags & EQR_FLAG_EARLY) && level_logged[shot][tone]) {
      int64_t margin = level_margin[shot][tone];
      int64_t above_guard = margin - entry->guard;
      int edge = above_guard >= LEVEL_ALLOWANCE - 1 && above_guard <= LEVEL_ALLOWANCE + 1;
      outcome[OUT_BELOW] = above_guard == LEVEL_ALLOWANCE - 1;
      outcome[OUT_AT] = above_guard == LEVEL_ALLOWANCE;
      outcome[OUT_ABOVE] = above_guard == LEVEL_ALLOWANCE + 1;
      for (int boundary = 0; boundary < 3; boundary++)
        outcome[OUT_S01 + boundary] = edge && ((level_boundaries[shot][tone] >> boundary) & 1);
      outcome[OUT_LO_BELOW] = !guarded && margin == entry->conf_lo - 1;
      outcome[OUT_LO] = !guarded && margin == entry->conf_lo;
      outcome[OUT_HI_BELOW] = !guarded && margin == entry->conf_hi - 1;
      outcome[OUT_HI] = !guarded && margin == entry->conf_hi;
      outcome[OUT_WRAP] = margin >= ((entry->guard + LEVEL_ALLOWANCE) & FIELD_TOP);
    }
    for (int kind = 0; kind < OUTCOMES; kind++) {
      reached[kind] += outcome[kind];
      phase_reached[phase][kind] += outcome[kind];
    }

    /* The exact state rules every full result without GUARD */
    guard_missing += (model_flags & EQR_FLAG_GUARD) && !(seen_flags & EQR_FLAG_GUARD);
    guard_extra += !(model_flags & EQR_FLAG_GUARD) && (seen_flags & EQR_FLAG_GUARD);
    if (!(model_flags & (EQR_FLAG_GUARD | EQR_FLAG_EARLY)) && !(seen_flags & EQR_FLAG_GUARD)) {
      open++;
      exact_differs += seen_state != model_state;
    }
    top_open += entry->guard > FIELD_TOP - LEVEL_ALLOWANCE - 1 && !(model_flags & (EQR_FLAG_GUARD | EQR_FLAG_EARLY));
    clipped += (model_flags & (EQR_FLAG_SATURATED | EQR_FLAG_OUTLIER)) != 0;
  }

  /* Check that the stimulus reached every outcome the phases ask for */
  long wanted[OUTCOMES] = {0};
  for (int phase = 0; phase < level_phase_count; phase++)
    for (int kind = 0; kind < OUTCOMES; kind++) wanted[kind] |= (level_phases[phase].reach >> kind) & 1;
  for (int kind = 0; kind < OUTCOMES; kind++) {
    report("%s: %ld results", outcome_names[kind], reached[kind]);
    if (wanted[kind])
      checkf(reached[kind] >= OUTCOME_MIN, "%ld results with %s, at least %d wanted", reached[kind],
             outcome_names[kind], OUTCOME_MIN);
  }

  /* Check each phase on its own, so that one phase cannot stand in for another */
  for (int phase = 0; phase < level_phase_count; phase++) {
    const struct level_phase *entry = &level_phases[phase];
    const long *count = phase_reached[phase];
    char line[1024];
    int used = snprintf(line, sizeof line, "phase %d, guard %d, conf %d and %d:", phase, entry->guard,
                        entry->conf_lo, entry->conf_hi);
    const char *separator = " ";
    for (int kind = 0; kind < OUTCOMES && used < (int)sizeof line; kind++) {
      if (!((entry->reach >> kind) & 1)) continue;
      used +=
          snprintf(line + used, sizeof line - (size_t)used, "%s%s %ld", separator, outcome_names[kind], count[kind]);
      separator = ", ";
    }
    printf("[%s] %s\n", scenario_name, line);
    for (int kind = 0; kind < OUTCOMES; kind++)
      if ((entry->reach >> kind) & 1)
        checkf(count[kind] > 0, "phase %d (guard %d, conf %d and %d) has no result with %s", phase, entry->guard,
               entry->conf_lo, entry->conf_hi, outcome_names[kind]);
  }

  report("%ld full and %ld early results, %ld full results without GUARD compared with the exact state", full, early,
         open);
  report("exact state differs on %ld, GUARD missing on %ld and extra on %ld, confidence differs on %ld, "
         "bit-true state differs on %ld",
         exact_differs, guard_missing, guard_extra, conf_differs, state_differs);
  checkf(exact_differs == 0, "%ld results without GUARD whose state differs from the exact state", exact_differs);
  checkf(guard_missing == 0 && guard_extra == 0, "GUARD missing on %ld and extra on %ld results", guard_missing,
         guard_extra);
  checkf(conf_differs == 0, "%ld confidence codes differ from the model", conf_differs);
  checkf(state_differs == 0, "%ld states differ from the model", state_differs);
  checkf(unchecked == 0, "%ld records whose state, confidence or flags the model does not follow", unchecked);
  checkf(unlogged == 0, "%ld full results without a model margin", unlogged);
  checkf(top_open == 0, "%ld full results without GUARD in the model at guard 2^21 - 7 or above", top_open);
  checkf(clipped == 0, "%ld results SATURATED or OUTLIER in the model, where the plan has none", clipped);
}

/* Guards 0, 1, 5, 6 and 7, each with six pairs of confidence levels */
#define LOW_PHASE(g, lo, hi, early, reach) {g, lo, hi, early, PLACE_SMALL, (g) + LEVEL_ALLOWANCE, reach}
#define LOW_ALL (REACH_GUARD | REACH_OPEN | REACH_EDGE)
#define LOW_GUARD(g)                                                                                       \
  LOW_PHASE(g, 0, 0, 0, LOW_ALL | REACH_CONF3), LOW_PHASE(g, g, g, 1, LOW_ALL | REACH_CONF3 | REACH_EARLY),  \
      LOW_PHASE(g, (g) + 2, (g) + 4, 0, LOW_ALL | REACH_CONF3),                                            \
      LOW_PHASE(g, (g) + 9, (g) + 13, 1,                                                                   \
                LOW_ALL | REACH_CONF1 | REACH_CONF2 | REACH_CONF3 | REACH_LEVELS | REACH_EARLY),            \
      LOW_PHASE(g, (g) + 12, (g) + 8, 0, LOW_ALL | REACH_CONF1 | REACH_CONF3 | REACH_LEVELS),              \
      LOW_PHASE(g, (g) + LEVEL_ALLOWANCE, (g) + LEVEL_ALLOWANCE + 1, 1,                                     \
                LOW_ALL | REACH_CONF2 | REACH_CONF3 | (REACH_LEVELS & ~REACH(OUT_LO_BELOW)))

static const struct level_phase low_phases[] = {
    LOW_GUARD(0), LOW_GUARD(1), LOW_GUARD(5), LOW_GUARD(6), LOW_GUARD(7),
};

static void build_guard_low_levels(void) {
  level_build(low_phases, (int)(sizeof low_phases / sizeof low_phases[0]), LEVEL_SHOTS, 300, -200, 17, 0);
}

/* Guards from 2^21 - 7 to 2^21 - 1, small margins and margins near 2^19 */
#define TOP_PHASE(g, lo, hi, early, place)                                   \
  {g, lo, hi, early, place, 5,                                               \
   REACH_GUARD | ((early) ? REACH_EARLY : 0) | ((g) > FIELD_TOP - LEVEL_ALLOWANCE ? REACH_WRAP : 0)}
#define TOP_GUARD(g)                                                                                      \
  TOP_PHASE(g, 0, 0, 0, PLACE_SMALL), TOP_PHASE(g, FIELD_TOP, FIELD_TOP, 1, PLACE_SMALL),                 \
      TOP_PHASE(g, FIELD_TOP, 0, 0, PLACE_HALF)

static const struct level_phase top_phases[] = {
    TOP_GUARD(FIELD_TOP - 6),
    TOP_GUARD(FIELD_TOP - 5),
    TOP_GUARD(FIELD_TOP - 4),
    TOP_GUARD(FIELD_TOP - 3),
    TOP_GUARD(FIELD_TOP - 2),
    TOP_GUARD(FIELD_TOP - 1),
    TOP_GUARD(FIELD_TOP),
    {0, FIELD_TOP, FIELD_TOP, 0, PLACE_HALF, 0, REACH_OPEN | REACH_CONF1},
    {0, 0, FIELD_TOP, 1, PLACE_HALF, 0, REACH_OPEN | REACH_CONF2 | REACH_EARLY},
    {0, FIELD_TOP, 0, 0, PLACE_SMALL, 14, REACH_GUARD | REACH_OPEN | REACH_CONF3},
};

static void build_guard_top_levels(void) {
  level_build(top_phases, (int)(sizeof top_phases / sizeof top_phases[0]), LEVEL_SHOTS, 300, -200, 17, 0);
}

/* Margins near 2^19, 2^20 and the largest that z and the offsets allow */
#define WIDE_HALF 524288
#define WIDE_ONE 1048576
#define WIDE_LARGEST 1548000
#define WIDE_ALL (REACH_GUARD | REACH_OPEN | REACH_EDGE)

static const struct level_phase wide_phases[] = {
    {WIDE_HALF - 6, WIDE_HALF + 4, WIDE_HALF + 12, 0, PLACE_WIDE, WIDE_HALF,
     WIDE_ALL | REACH_CONF1 | REACH_CONF2 | REACH_CONF3 | REACH_LEVELS},
    {WIDE_ONE - 6, WIDE_ONE + 4, WIDE_ONE + 12, 1, PLACE_WIDE, WIDE_ONE,
     WIDE_ALL | REACH_CONF1 | REACH_CONF2 | REACH_CONF3 | REACH_LEVELS | REACH_EARLY},
    {WIDE_ONE - 7, WIDE_ONE - 1, WIDE_ONE, 0, PLACE_WIDE, WIDE_ONE,
     WIDE_ALL | REACH_CONF2 | REACH_CONF3 | (REACH_LEVELS & ~REACH(OUT_LO_BELOW))},
    {WIDE_ONE - 6, WIDE_ONE, WIDE_ONE - 3, 0, PLACE_WIDE, WIDE_ONE, WIDE_ALL | REACH_CONF3 | REACH(OUT_LO)},
    {WIDE_LARGEST - 6, WIDE_LARGEST + 4, WIDE_LARGEST + 12, 1, PLACE_WIDE, WIDE_LARGEST,
     WIDE_ALL | REACH_CONF1 | REACH_CONF2 | REACH_CONF3 | REACH_LEVELS | REACH_EARLY},
    {FIELD_TOP, 0, 0, 0, PLACE_WIDE, WIDE_ONE, REACH_GUARD | REACH_WRAP},
    {FIELD_TOP - 6, 0, 0, 0, PLACE_WIDE, WIDE_LARGEST, REACH_GUARD},
    {0, FIELD_TOP, FIELD_TOP, 0, PLACE_WIDE, WIDE_LARGEST, REACH_OPEN | REACH_CONF1},
    {0, WIDE_ONE, FIELD_TOP, 0, PLACE_WIDE, WIDE_ONE,
     REACH_OPEN | REACH_CONF1 | REACH_CONF2 | REACH(OUT_LO_BELOW) | REACH(OUT_LO)},
};

static void build_guard_wide_margins(void) {
  level_build(wide_phases, (int)(sizeof wide_phases / sizeof wide_phases[0]), WIDE_SHOTS, 1200, -700, 18, 1);
}

const struct scenario eqr_guard_scenarios[] = {
    {"guard_low_levels", build_guard_low_levels, level_finish},
    {"guard_top_levels", build_guard_top_levels, level_finish},
    {"guard_wide_margins", build_guard_wide_margins, level_finish},
};

const int eqr_guard_scenario_count = (int)(sizeof eqr_guard_scenarios / sizeof eqr_guard_scenarios[0]);
