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

const struct scenario eqr_target_scenarios[] = {
    {"feedback_latency", build_feedback_latency, finish_feedback_latency},
    {"early_latency", build_early_latency, finish_early_latency},
    {"accuracy_low", build_accuracy_low, finish_accuracy},
    {"accuracy_mid", build_accuracy_mid, finish_accuracy},
    {"accuracy_high", build_accuracy_high, finish_accuracy},
};

const int eqr_target_scenario_count = (int)(sizeof eqr_target_scenarios / sizeof eqr_target_scenarios[0]);
