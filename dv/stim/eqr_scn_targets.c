/* Eder-QRS latency and accuracy scenarios */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define EARLY_CHANNEL CONDITIONAL_CHANNEL
#define EARLY_SHOTS 32
#define LATENCY_SHOTS 32
#define PARITY_SHOTS 16
#define ACCURACY_SHOTS 10000
#define ACCURACY_LENGTH 32
#define ACCURACY_AMPLITUDE 40.0
#define IQ_LIMIT 2

static int scenario_tones;

/* Full window, all tones, WAIT, BRANCH and TRIG at RTIME + 3 */
static void build_feedback_latency(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, EQR_MAX_WINDOW, 1, 0, 1, 0};
  default_stim(tones, shape.length);
  configure(&shape);

  note("full windows on every tone, mask branch");
  feedback_program(&shape, LATENCY_SHOTS, 0, 3);
  run_to_halt(200000, EQR_STATE_HALTED);
  drain(20000);

  note("full windows on every tone, parity branch");
  feedback_program(&shape, PARITY_SHOTS, 1, 3);
  run_to_halt(200000, EQR_STATE_HALTED);
  drain(20000);

  note("RTIME + 2 is rejected as late");
  expect_reg(EQR_ERR(EQR_ERR_LATE), 0, 0xFFFFFFFFu);
  feedback_program(&shape, 2, 0, 2);
  run_to_halt(100000, EQR_STATE_ABORTED);
  expect_state(EQR_STATE_ABORTED, EQR_ABORT_LATE);
  expect_reg(EQR_ERR(EQR_ERR_LATE), 1, 0xFFFFFFFFu);
  drain(20000);
  scenario_tones = tones;
  expected_records = (LATENCY_SHOTS + PARITY_SHOTS + 1) * tones;
  latency_exact = SPEC_LATENCY;
  latency_expected_count = LATENCY_SHOTS + PARITY_SHOTS;
}

static void finish_feedback_latency(void) {
  int64_t ts = -1;
  int feedback = seen_triggers_on(FEEDBACK_CHANNEL, -1, &ts);
  checkf(feedback == LATENCY_SHOTS + PARITY_SHOTS, "%d dependent triggers, expected %d", feedback,
         LATENCY_SHOTS + PARITY_SHOTS);
  report("RTIME + 3 met on %d shots with %d-cycle windows on %d tones, RTIME + 2 aborted LATE", feedback,
         EQR_MAX_WINDOW, scenario_tones);
}

/* Early decision on every tone, dependent trigger on its own channel */
static void build_early_latency(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, EQR_MAX_WINDOW, 0, mask, 16, 0};
  default_stim(tones, shape.length);
  stim.delay_samples = 0;
  configure(&shape);
  uint64_t program[] = {
      ins_set(1, EARLY_SHOTS),
      ins_setref(BASE_NOW, 16),
      ins_measure(BASE_TREF, 0, 0, 0, mask, shape.length),
      ins_wait(0, mask, (uint32_t)(shape.length + 300), 9),
      ins_branch(mask, mask, 0, EQR_POLICY_DEFAULT, 5, 5),
      ins_trig(BASE_RTIME, 3, EARLY_CHANNEL, 0x20, 0),
      ins_waituntil((uint32_t)(stim.delay_cycles + shape.length + 40)),
      ins_loop(1, 1),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  note("early decision on every tone from cycle 15");
  run_to_halt(200000, EQR_STATE_HALTED);
  drain(20000);
  scenario_tones = tones;
  expected_records = EARLY_SHOTS * tones;
}

static void finish_early_latency(void) {
  static int cycles[EARLY_SHOTS * EQR_STIM_TONES];
  static int start_to_trigger[EARLY_SHOTS];
  int early = 0;
  for (int index = 0; index < seen_record_count(); index++) {
    uint64_t beat0 = seen_record_at(index)->beat0;
    if (REC_FLAGS(beat0) & EQR_FLAG_EARLY) cycles[early++] = REC_CYCLE(beat0);
  }

  /* The trigger follows the last tone's result, whose window cycle ends on ADC cycle first + cycle */
  int pairs = 0;
  for (int shot = 0; shot < EARLY_SHOTS; shot++) {
    const struct eqr_stim_shot *played = eqr_stim_shot_at(shot);
    const struct seen_record *list[EQR_STIM_TONES];
    int count = records_of_shot((unsigned)shot, list, EQR_STIM_TONES);
    int fired_index = -1;
    int64_t fired = -1;
    for (int index = 0; index < seen_trigger_count(); index++) {
      const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
      if (entry->channel == EARLY_CHANNEL && ++fired_index == shot) fired = entry->ts;
    }
    if (!played || count != scenario_tones || fired < 0) {
      checkf(0, "shot %d: feedline shot, %d records or dependent trigger missing", shot, count);
      continue;
    }
    int last = 0;
    for (int index = 0; index < count; index++)
      if (REC_CYCLE(list[index]->beat0) > last) last = REC_CYCLE(list[index]->beat0);
    int64_t due = played->first_cycle + last + SPEC_LATENCY;
    checkf(fired == due, "shot %d: dependent trigger at %lld, expected %lld (decision cycle %d)", shot,
           (long long)fired, (long long)due, last);
    start_to_trigger[pairs++] = (int)(fired - played->first_cycle);
  }

  report("early decisions: %d of %d results", early, seen_record_count());
  checkf(early > 0, "some results decide early");
  if (early > 0) report("early decisions: median decision cycle %d", median_int(cycles, early));
  if (pairs > 0)
    report("early decisions: median %d cycles from window start to the dependent trigger, over %d shots",
           median_int(start_to_trigger, pairs), pairs);
}

/* State accuracy against the model at three separation SNRs */
struct accuracy_level {
  const char *name;
  double snr;
};

static const struct accuracy_level levels[] = {
    {"low", 2.0},
    {"mid", 4.0},
    {"high", 8.0},
};

static const struct accuracy_level *level;

static void build_accuracy(const struct accuracy_level *chosen) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, ACCURACY_LENGTH, 0, 0, 1, 0};
  level = chosen;
  default_stim(tones, shape.length);
  for (int tone = 0; tone < EQR_STIM_TONES; tone++) stim.amplitude[tone] = ACCURACY_AMPLITUDE;
  stim.noise_sigma = 2.0 * ACCURACY_AMPLITUDE * sqrt(4.0 * ACCURACY_LENGTH) / chosen->snr;
  configure(&shape);
  backpressure_program(&shape, ACCURACY_SHOTS, ACCURACY_LENGTH);
  note("10000 back-to-back 32-cycle shots on every tone");
  run_to_halt(2 * ACCURACY_SHOTS * ACCURACY_LENGTH, EQR_STATE_HALTED);
  drain(40000);
  scenario_tones = tones;
  expected_records = ACCURACY_SHOTS * tones;
  cycle_limit = 4 * ACCURACY_SHOTS * ACCURACY_LENGTH;
}

static void build_accuracy_low(void) { build_accuracy(&levels[0]); }
static void build_accuracy_mid(void) { build_accuracy(&levels[1]); }
static void build_accuracy_high(void) { build_accuracy(&levels[2]); }

static void finish_accuracy(void) {
  static const uint64_t state_field = 3ull << EQR_REC_STATE_SHIFT;
  long outside[EQR_STIM_TONES] = {0};
  long results[EQR_STIM_TONES] = {0};
  long guarded[EQR_STIM_TONES] = {0};
  long mismatches = 0, unchecked = 0, guard_differs = 0, conf_differs = 0;
  long largest = 0;

  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *entry = seen_record_at(index);
    int tone = REC_TONE(entry->beat0);
    results[tone]++;
    if ((entry->mask0 & state_field) != state_field) unchecked++;

    /* Compare the state on every result that the model does not flag GUARD */
    if (REC_FLAGS(entry->expect0) & EQR_FLAG_GUARD) {
      guarded[tone]++;
    } else {
      outside[tone]++;
      if (REC_STATE(entry->beat0) != REC_STATE(entry->expect0)) mismatches++;
    }
    guard_differs += ((REC_FLAGS(entry->beat0) ^ REC_FLAGS(entry->expect0)) & EQR_FLAG_GUARD) != 0;
    conf_differs += REC_CONF(entry->beat0) != REC_CONF(entry->expect0);

    long difference_i = labs((long)REC_I(entry->beat1) - (long)REC_I(entry->expect1));
    long difference_q = labs((long)REC_Q(entry->beat1) - (long)REC_Q(entry->expect1));
    if (difference_i > largest) largest = difference_i;
    if (difference_q > largest) largest = difference_q;
  }

  report("SNR is |mean of state 1 - mean of state 0| / noise sigma of the integrated point, 2 A sqrt(4 L) / sigma");
  report("%s SNR %.0f: amplitude %.0f LSB, sample noise sigma %.1f LSB, window %d cycles", level->name, level->snr,
         ACCURACY_AMPLITUDE, stim.noise_sigma, ACCURACY_LENGTH);
  long total_outside = 0, total_guarded = 0;
  for (int tone = 0; tone < scenario_tones; tone++) {
    report("%s SNR tone %d: %ld shots, %ld with GUARD, %ld states compared", level->name, tone, results[tone],
           guarded[tone], outside[tone]);
    checkf(results[tone] == ACCURACY_SHOTS, "tone %d has %ld results, expected %d", tone, results[tone],
           ACCURACY_SHOTS);
    total_outside += outside[tone];
    total_guarded += guarded[tone];
  }
  report("%s SNR: %d shots per tone, %ld results with GUARD, %ld states compared, %ld state mismatches, "
         "%ld GUARD flags and %ld confidence codes differ, largest IQ difference %ld LSB",
         level->name, ACCURACY_SHOTS, total_guarded, total_outside, mismatches, guard_differs, conf_differs,
         largest);
  checkf(mismatches == 0, "%ld state mismatches on results without GUARD", mismatches);
  checkf(guard_differs == 0 && conf_differs == 0, "%ld GUARD flags and %ld confidence codes differ from the model",
         guard_differs, conf_differs);
  checkf(unchecked == 0, "%ld records with the state left unchecked", unchecked);
  checkf(largest <= IQ_LIMIT, "largest IQ difference %ld LSB, limit %d", largest, IQ_LIMIT);
  checkf(total_outside > 0, "some results lie outside the guard band");
}

/* Results just outside the guard band of the integer chain */
#define GUARD_LENGTH 32
#define GUARD_SHIFT 13
#define GUARD_ALLOWANCE 6
#define GUARD_FAR 500
#define GUARD_RAW_I 9
#define GUARD_RAW_Q (-5)
#define NORMAL_45 23170

/* From the reference model */
void eqr_nco(uint32_t phi, int *sin_out, int *cos_out);

struct guard_case {
  int guard, conf_lo, conf_hi;
  int state, margin;
  int report;
};

static const struct guard_case guard_cases[] = {
    {0, 20, 40, 1, 0, 1},
    {0, 20, 40, 0, 5, 0},    {0, 20, 40, 0, 6, 0},     {0, 20, 40, 0, 7, 0},
    {0, 20, 40, 1, 5, 0},    {0, 20, 40, 1, 6, 0},     {0, 20, 40, 2, 5, 0},
    {0, 20, 40, 2, 6, 0},    {0, 20, 40, 2, 7, 0},     {0, 20, 40, 0, 19, 0},
    {0, 20, 40, 1, 20, 0},   {0, 20, 40, 2, 39, 0},    {0, 20, 40, 0, 40, 0},
    {0, 0, 3, 1, 5, 0},      {0, 0, 3, 1, 6, 0},       {40, 46, 47, 0, 39, 0},
    {40, 46, 47, 1, 40, 0},  {40, 46, 47, 2, 45, 0},   {40, 46, 47, 0, 46, 0},
    {40, 46, 47, 1, 47, 0},  {40, 100, 200, 2, 45, 0}, {40, 100, 200, 0, 46, 0},
    {40, 100, 200, 1, 47, 0}, {40, 100, 200, 2, 99, 0}, {40, 100, 200, 0, 100, 0},
    {40, 100, 200, 1, 199, 0}, {40, 100, 200, 2, 200, 0},
};

#define GUARD_CASES ((int)(sizeof guard_cases / sizeof guard_cases[0]))

struct guard_tone {
  uint32_t phase;
  int32_t weight_re, weight_im;
  int64_t sum_re, sum_im;
  int64_t z_re, z_im;
};

static struct guard_tone guard_tones[EQR_STIM_TONES];

static uint32_t guard_pair(int32_t low, int32_t high) { return ((uint32_t)low & 0xFFFFu) | ((uint32_t)high & 0xFFFFu) << 16; }

static int64_t round_shift(int64_t value, int shift) { return (value + ((int64_t)1 << (shift - 1))) >> shift; }

/* Integrated sum of a constant sample at F = 0, rounded as the demodulator rounds it */
static void guard_sum(struct guard_tone *entry) {
  int sin_v, cos_v;
  eqr_nco(entry->phase, &sin_v, &cos_v);
  int64_t corrected_i = 16 * GUARD_RAW_I;
  int64_t corrected_q = 16 * GUARD_RAW_Q;
  int64_t d_re = round_shift(4 * (corrected_i * cos_v + corrected_q * sin_v), 19);
  int64_t d_im = round_shift(4 * (corrected_q * cos_v - corrected_i * sin_v), 19);
  entry->sum_re = GUARD_LENGTH * (entry->weight_re * d_re - entry->weight_im * d_im);
  entry->sum_im = GUARD_LENGTH * (entry->weight_re * d_im + entry->weight_im * d_re);
  entry->z_re = round_shift(entry->sum_re, GUARD_SHIFT);
  entry->z_im = round_shift(entry->sum_im, GUARD_SHIFT);
}

/* Sum of the two rounding residuals of z, which sets the sign of the unrounded s01 at e01 = 0 */
static double guard_residual(const struct guard_tone *entry) {
  return ldexp((double)entry->sum_re, -GUARD_SHIFT) - (double)entry->z_re +
         ldexp((double)entry->sum_im, -GUARD_SHIFT) - (double)entry->z_im;
}

/* Offsets that put every s on its offset, with the case's state at its margin */
static void guard_offsets(const struct guard_case *entry, int32_t *e01, int32_t *e02, int32_t *e12) {
  if (entry->report) {
    *e01 = 0;
    *e02 = -GUARD_FAR;
    *e12 = -GUARD_FAR;
  } else if (entry->state == 0) {
    *e01 = -entry->margin;
    *e02 = -GUARD_FAR;
    *e12 = -GUARD_FAR;
  } else if (entry->state == 1) {
    *e01 = GUARD_FAR;
    *e02 = -GUARD_FAR;
    *e12 = -entry->margin;
  } else {
    *e01 = -GUARD_FAR;
    *e02 = entry->margin;
    *e12 = GUARD_FAR;
  }
}

static void guard_swap(void) {
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

static void build_guard_edge(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, GUARD_LENGTH, 0, 0, 1, 0};
  scenario_tones = tones;

  /* Set a constant converter output with no tone and no noise */
  default_stim(tones, GUARD_LENGTH);
  for (int tone = 0; tone < EQR_STIM_TONES; tone++) stim.amplitude[tone] = 0.0;
  stim.noise_sigma = 0.0;
  stim.dc_i = GUARD_RAW_I;
  stim.dc_q = GUARD_RAW_Q;
  stim.p_excited = 0.0;
  stim.p_leak = 0.0;
  stim.p_decay = 0.0;

  /* Pick weights whose residual sum alternates in sign from tone to tone */
  for (int tone = 0; tone < tones; tone++) {
    struct guard_tone *entry = &guard_tones[tone];
    double angle = 0.3 + 0.7 * tone;
    entry->phase = 0x01234567u + 0x10000000u * (uint32_t)tone;
    entry->weight_im = clamp16(UNIT_WEIGHT * sin(angle));
    for (int step = 0; step < 256; step++) {
      entry->weight_re = clamp16(UNIT_WEIGHT * cos(angle)) + step;
      guard_sum(entry);
      double residual = guard_residual(entry);
      if (tone % 2 == 0 ? residual < -0.05 : residual > 0.05) break;
    }
  }

  note("constant (9, -5) at F = 0, centre on the rounded z of each tone");
  write_reg(EQR_DELAY, (uint32_t)stim.delay_cycles | (uint32_t)stim.delay_samples << 8);
  write_reg(EQR_DC, 0);
  write_reg(EQR_IQ_M0, guard_pair(16384, 0));
  write_reg(EQR_IQ_M1, guard_pair(0, 16384));
  for (int tone = 0; tone < tones; tone++) {
    const struct guard_tone *entry = &guard_tones[tone];
    write_reg(EQR_NCO_FREQ(tone), 0);
    write_reg(EQR_NCO_PHASE(tone), entry->phase);
    write_reg(EQR_INTEG(tone), 1u << EQR_INTEG_MIN_LENGTH_SHIFT);
    write_reg(EQR_DISC_SHIFT(tone), GUARD_SHIFT);
    write_reg(EQR_CENTRE_I(tone), (uint32_t)entry->z_re & 0x3FFFFu);
    write_reg(EQR_CENTRE_Q(tone), (uint32_t)entry->z_im & 0x3FFFFu);
    write_reg(EQR_ROT(tone), guard_pair(16384, 0));
    write_reg(EQR_RADIUS2_LO(tone), 0xFFFFFFFFu);
    write_reg(EQR_RADIUS2_HI(tone), 0xFFu);
    uint64_t word = (uint64_t)(uint16_t)entry->weight_re | (uint64_t)(uint16_t)entry->weight_im << 16;
    for (int index = 0; index < GUARD_LENGTH; index++) write_word(EQR_KERNEL(tone, index), word);
  }
  backpressure_program(&shape, 1, GUARD_LENGTH + 16);

  /* Run one shot per case, every tone on the same boundaries */
  for (int index = 0; index < GUARD_CASES; index++) {
    const struct guard_case *entry = &guard_cases[index];
    int32_t e01, e02, e12;
    guard_offsets(entry, &e01, &e02, &e12);
    if (entry->report) note("guard 0, s01 = 0 in the integer chain, normals 23170 on s01 only");
    for (int tone = 0; tone < tones; tone++) {
      write_reg(EQR_B01(tone), guard_pair(NORMAL_45, NORMAL_45));
      write_reg(EQR_B02(tone), entry->report ? 0 : guard_pair(-NORMAL_45, NORMAL_45));
      write_reg(EQR_B12(tone), entry->report ? 0 : guard_pair(NORMAL_45, -NORMAL_45));
      write_reg(EQR_E01(tone), (uint32_t)e01 & 0xFFFFFu);
      write_reg(EQR_E02(tone), (uint32_t)e02 & 0xFFFFFu);
      write_reg(EQR_E12(tone), (uint32_t)e12 & 0xFFFFFu);
      write_reg(EQR_GUARD(tone), (uint32_t)entry->guard);
      write_reg(EQR_CONF_LO(tone), (uint32_t)entry->conf_lo);
      write_reg(EQR_CONF_HI(tone), (uint32_t)entry->conf_hi);
    }
    guard_swap();
    run_to_halt(4000, EQR_STATE_HALTED);
    drain(4000);
  }
  expected_records = GUARD_CASES * tones;
}

static void finish_guard_edge(void) {
  int compared = 0, guarded = 0, flipped = 0;
  int iq_shift = 18 + log2_int(EQR_MAX_WINDOW);
  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *record = seen_record_at(index);
    unsigned shot = REC_SHOT(record->beat0);
    int tone = REC_TONE(record->beat0);
    if ((int)shot >= GUARD_CASES || tone >= scenario_tones) {
      checkf(0, "record of shot %u tone %d outside the plan", shot, tone);
      continue;
    }
    const struct guard_case *entry = &guard_cases[shot];
    const struct guard_tone *setting = &guard_tones[tone];

    /* Work out the record from the rule, every s on its offset */
    int band = entry->margin < entry->guard + GUARD_ALLOWANCE;
    int conf = band ? 0 : entry->margin >= entry->conf_hi ? 3 : entry->margin >= entry->conf_lo ? 2 : 1;
    unsigned flags = band ? EQR_FLAG_GUARD : 0;
    int state = REC_STATE(record->beat0);
    checkf(state == entry->state && REC_CONF(record->beat0) == conf && REC_FLAGS(record->beat0) == flags,
           "shot %u tone %d, guard %d, state %d at margin %d: state %d, confidence %d, flags 0x%03x, expected "
           "state %d, confidence %d, flags 0x%03x",
           shot, tone, entry->guard, entry->state, entry->margin, state, REC_CONF(record->beat0),
           REC_FLAGS(record->beat0), entry->state, conf, flags);
    checkf(REC_I(record->beat1) == (int32_t)round_shift(setting->sum_re, iq_shift) &&
               REC_Q(record->beat1) == (int32_t)round_shift(setting->sum_im, iq_shift),
           "shot %u tone %d: IQ (%d, %d) against the sum worked out here", shot, tone, REC_I(record->beat1),
           REC_Q(record->beat1));
    if (band) {
      guarded++;
    } else {
      compared++;
    }
    if (entry->report) {
      double s01 = NORMAL_45 / 32768.0 * guard_residual(setting);
      int unrounded = s01 < 0 ? 0 : 1;
      flipped += unrounded != state;
      report("tone %d: s01 = 0 in the integer chain, %.4f unrounded, state %d, flags 0x%03x", tone, s01, state,
             REC_FLAGS(record->beat0));
    }
  }
  report("%d results with GUARD, %d outside the band, %d tones at s01 = 0 whose unrounded state differs", guarded,
         compared, flipped);
  checkf(flipped > 0, "the unrounded state differs at s01 = 0 on some tone");
}

const struct scenario eqr_target_scenarios[] = {
    {"feedback_latency", build_feedback_latency, finish_feedback_latency},
    {"early_latency", build_early_latency, finish_early_latency},
    {"accuracy_low", build_accuracy_low, finish_accuracy},
    {"accuracy_mid", build_accuracy_mid, finish_accuracy},
    {"accuracy_high", build_accuracy_high, finish_accuracy},
    {"guard_edge", build_guard_edge, finish_guard_edge},
};

const int eqr_target_scenario_count = (int)(sizeof eqr_target_scenarios / sizeof eqr_target_scenarios[0]);
