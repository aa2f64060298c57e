/* Eder-QRS window pair scenarios */
#include <stdint.h>

#include "eqr_scn_lib.h"

#define PAIRS_LONG 64
#define PAIRS_SHORT 32
#define PAIRS_LEAD 40
#define PAIRS_TIMEOUT 1000
#define PAIRS_MARK 0x50
#define PAIRS_FAIL 0x7D
#define PAIRS_RTIME_OFFSET 3
#define PAIRS_WINDOWS 3

/* Two COLLISION windows whose triggers are one cycle apart. With the default delay of 6 cycles and
   1 sample, offset 3 at T puts the first sample in lane 0 of ADC cycle T + 7 and offsets 0 to 2 at T + 1
   put it in lanes 1 to 3 of that cycle. The long window ahead either covers the pair or has its last
   sample in the pair's ADC cycle. Reversed, the later window is armed first and heads the queue. */
struct pair_case {
  const char *title;
  int long_offset;
  int early_t;
  int early_offset;
  int late_offset;
  int reversed;
};

static const struct pair_case pair_cases[] = {
    {"pair inside a long window, armed in sample order", 0, 20, 3, 0, 0},
    {"pair inside a long window, armed against sample order", 0, 20, 3, 0, 1},
    {"pair in the last ADC cycle of a long window, armed in sample order", 2, PAIRS_LONG - 1, 3, 1, 0},
    {"pair in the last ADC cycle of a long window, armed against sample order", 2, PAIRS_LONG - 1, 3, 1, 1},
};

#define PAIR_CASES ((int)(sizeof pair_cases / sizeof pair_cases[0]))
#define PAIR_RUNS (2 * PAIR_CASES)

static int scenario_tones;

static void expect_counter(int index, uint32_t value) { expect_reg(EQR_ERR(index), value, 0xFFFFFFFFu); }

static int64_t first_sample(int64_t ts, int offset) {
  return 4 * (ts + stim.delay_cycles) + offset + stim.delay_samples;
}

/* One run per case and watched window. The WAIT names the window at the head of the pair (register 1) or
   the one behind it (register 2), and the marker at RTIME + 3 shows the cycle of its null result. */
static void pair_program(const struct pair_case *entry, int behind, int mark) {
  int mask = all_tones(scenario_tones);
  uint64_t early = ins_measure(BASE_TREF, (uint32_t)entry->early_t, entry->early_offset, 0, mask, PAIRS_SHORT);
  uint64_t late = ins_measure(BASE_TREF, (uint32_t)entry->early_t + 1, entry->late_offset, 0, mask, PAIRS_SHORT);
  uint64_t program[12];
  int pc = 0;
  program[pc++] = ins_setref(BASE_NOW, PAIRS_LEAD);
  program[pc++] = ins_measure(BASE_TREF, 0, entry->long_offset, 3, mask, PAIRS_LONG);
  program[pc++] = (entry->reversed ? late : early) | EQR_F_REG(1);
  program[pc++] = (entry->reversed ? early : late) | EQR_F_REG(2);
  int wait_at = pc++;
  program[pc++] = ins_trig(BASE_RTIME, PAIRS_RTIME_OFFSET, MARKER_CHANNEL, mark, 0);
  program[pc++] = ins_halt();
  int fail = pc;
  program[pc++] = ins_irq(PAIRS_FAIL);
  program[pc++] = ins_halt();
  program[wait_at] = ins_wait(behind ? 2 : 1, mask, PAIRS_TIMEOUT, fail);
  load_program(program, pc);
  write_reg(EQR_START_PC, 0);
}

static void build_collision_twins(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, PAIRS_LONG, 0, 0, 1, 0};
  default_stim(tones, PAIRS_LONG);
  configure(&shape);
  scenario_tones = tones;
  write_reg(EQR_NEXT_SHOT, 0);
  sink(100);

  for (int run = 0; run < PAIR_RUNS; run++) {
    const struct pair_case *entry = &pair_cases[run / 2];
    if (run % 2 == 0) note(entry->title);
    note(run % 2 ? "WAIT on the window behind the head" : "WAIT on the head of the pair");
    pair_program(entry, run % 2, PAIRS_MARK + run);
    run_to_halt(20000, EQR_STATE_HALTED);
    drain(20000);
  }

  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_reg(EQR_NEXT_SHOT, PAIRS_WINDOWS * PAIR_RUNS, 0xFFFFu);
  expect_counter(EQR_ERR_COLLISION, 2 * PAIR_RUNS);
  expect_counter(EQR_ERR_LATE, 0);
  expect_counter(EQR_ERR_ABORTED, 0);
  expected_records = PAIRS_WINDOWS * PAIR_RUNS * tones;
}

/* Count the records of a shot that are COLLISION null records, and those that ran */
static void shot_kinds(unsigned shot, int *nulls, int *real) {
  const struct seen_record *list[EQR_STIM_TONES];
  int count = records_of_shot(shot, list, EQR_STIM_TONES);
  *nulls = 0;
  *real = 0;
  for (int index = 0; index < count && index < EQR_STIM_TONES; index++) {
    uint64_t beat0 = list[index]->beat0;
    if (REC_STATE(beat0) == STATE_NONE && REC_CONF(beat0) == 0 && REC_FLAGS(beat0) == EQR_FLAG_COLLISION &&
        REC_CYCLE(beat0) == 0 && list[index]->beat1 == 0)
      (*nulls)++;
    if (!(REC_FLAGS(beat0) & (EQR_FLAG_COLLISION | EQR_FLAG_ABORTED | EQR_FLAG_TIMEBASE)) &&
        REC_CYCLE(beat0) == PAIRS_LONG - 1)
      (*real)++;
  }
}

/* Readout triggers of one run, in time order: the long window, then the pair */
static int run_triggers(int run, const struct eqr_stim_trigger_seen **found) {
  int count = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *seen = seen_trigger_at(index);
    if (seen->channel != READOUT_CHANNEL) continue;
    int position = count++ - PAIRS_WINDOWS * run;
    if (position >= 0 && position < PAIRS_WINDOWS) found[position] = seen;
  }
  return count;
}

/* Both windows of each pair start in one ADC cycle F at or before the last sample of the long window and
   retire as COLLISION null windows. The head leaves the window queue in F + 1 and the window behind it in
   F + 2, and each null result is in the slots one cycle after its window leaves. */
static void finish_collision_twins(void) {
  int reached = 0;
  for (int run = 0; run < PAIR_RUNS; run++) {
    const struct pair_case *entry = &pair_cases[run / 2];
    int behind = run % 2;
    const struct eqr_stim_trigger_seen *found[PAIRS_WINDOWS] = {0};
    int total = run_triggers(run, found);
    if (!found[PAIRS_WINDOWS - 1]) {
      checkf(0, "run %d: three readout triggers seen (%d in all)", run, total);
      continue;
    }

    /* Check the geometry the triggers produced */
    int64_t long_last = first_sample(found[0]->ts, found[0]->offset) + 4 * PAIRS_LONG - 1;
    int64_t early = first_sample(found[1]->ts, found[1]->offset);
    int64_t late = first_sample(found[2]->ts, found[2]->offset);
    int64_t cycle = early >> 2;
    int same_cycle = found[2]->ts == found[1]->ts + 1 && (late >> 2) == cycle && early < late;
    int colliding = late <= long_last && early > first_sample(found[0]->ts, found[0]->offset);
    int long_ends_there = (long_last >> 2) == cycle;
    checkf(same_cycle && colliding && long_ends_there == (entry->long_offset != 0),
           "run %d: pair starts in lanes %d and %d of ADC cycle %lld, long window ends at lane %d of %lld", run,
           (int)(early & 3), (int)(late & 3), (long long)cycle, (int)(long_last & 3), (long long)(long_last >> 2));

    /* Check the records of the three shots */
    unsigned base = (unsigned)(PAIRS_WINDOWS * run);
    int nulls = 0;
    int real = 0;
    shot_kinds(base, &nulls, &real);
    checkf(real == scenario_tones && nulls == 0, "run %d: shot %u ran on %d of %d tones", run, base, real,
           scenario_tones);
    int pair_nulls = 0;
    for (unsigned shot = base + 1; shot < base + PAIRS_WINDOWS; shot++) {
      shot_kinds(shot, &nulls, &real);
      checkf(nulls == scenario_tones && real == 0, "run %d: shot %u has %d COLLISION null records of %d", run,
             shot, nulls, scenario_tones);
      pair_nulls += nulls;
    }

    /* Check the cycle of the watched null result */
    int64_t expected = cycle + 2 + behind + PAIRS_RTIME_OFFSET;
    int64_t seen_ts = -1;
    int markers = seen_triggers_on(MARKER_CHANNEL, PAIRS_MARK + run, &seen_ts);
    checkf(markers == 1 && seen_ts == expected,
           "run %d: WAIT on the %s of the pair, marker at ts %lld, expected %lld (F + %d)", run,
           behind ? "window behind the head" : "head", (long long)seen_ts, (long long)expected,
           2 + behind + PAIRS_RTIME_OFFSET);

    if (same_cycle && colliding && pair_nulls == 2 * scenario_tones) reached++;
  }
  report("two COLLISION windows in one ADC cycle reached in %d of %d runs", reached, PAIR_RUNS);
  checkf(reached == PAIR_RUNS, "every run reaches two COLLISION windows in one ADC cycle");
}

/* A third COLLISION window starts in lane 1 of ADC cycle F + 1, behind the pair of cycle F. The window
   behind the head of the pair leaves in F + 2, so the third reaches the head in F + 3 and leaves there. */
#define CHAIN_MARK 0x60

static void build_collision_chain(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, PAIRS_LONG, 0, 0, 1, 0};
  default_stim(tones, PAIRS_LONG);
  configure(&shape);
  scenario_tones = tones;
  write_reg(EQR_NEXT_SHOT, 0);

  uint64_t program[12];
  int pc = 0;
  program[pc++] = ins_setref(BASE_NOW, PAIRS_LEAD);
  program[pc++] = ins_measure(BASE_TREF, 0, 0, 0, mask, PAIRS_LONG);
  program[pc++] = ins_measure(BASE_TREF, 20, 3, 1, mask, PAIRS_SHORT);
  program[pc++] = ins_measure(BASE_TREF, 21, 0, 2, mask, PAIRS_SHORT);
  program[pc++] = ins_measure(BASE_TREF, 22, 0, 3, mask, PAIRS_SHORT);
  int wait_at = pc++;
  program[pc++] = ins_trig(BASE_RTIME, PAIRS_RTIME_OFFSET, MARKER_CHANNEL, CHAIN_MARK, 0);
  program[pc++] = ins_halt();
  int fail = pc;
  program[pc++] = ins_irq(PAIRS_FAIL);
  program[pc++] = ins_halt();
  program[wait_at] = ins_wait(3, mask, PAIRS_TIMEOUT, fail);
  load_program(program, pc);
  write_reg(EQR_START_PC, 0);

  note("a COLLISION pair in one ADC cycle and a third COLLISION window in the next");
  sink(100);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_counter(EQR_ERR_COLLISION, 3);
  expected_records = 4 * tones;
}

static void finish_collision_chain(void) {
  const struct eqr_stim_trigger_seen *found[4] = {0};
  int count = 0;
  for (int index = 0; index < seen_trigger_count() && count < 4; index++) {
    const struct eqr_stim_trigger_seen *seen = seen_trigger_at(index);
    if (seen->channel == READOUT_CHANNEL) found[count++] = seen;
  }
  if (count < 4) {
    checkf(0, "four readout triggers seen (%d)", count);
    return;
  }
  int64_t long_last = first_sample(found[0]->ts, found[0]->offset) + 4 * PAIRS_LONG - 1;
  int64_t cycle = first_sample(found[1]->ts, found[1]->offset) >> 2;
  int64_t third = first_sample(found[3]->ts, found[3]->offset);
  checkf((first_sample(found[2]->ts, found[2]->offset) >> 2) == cycle && (third >> 2) == cycle + 1 &&
             third <= long_last,
         "pair in ADC cycle %lld and the third window in the next, all inside the long window", (long long)cycle);
  for (unsigned shot = 1; shot < 4; shot++) {
    int nulls = 0;
    int real = 0;
    shot_kinds(shot, &nulls, &real);
    checkf(nulls == scenario_tones, "shot %u has %d COLLISION null records of %d", shot, nulls, scenario_tones);
  }
  int64_t seen_ts = -1;
  int markers = seen_triggers_on(MARKER_CHANNEL, CHAIN_MARK, &seen_ts);
  int64_t expected = cycle + 4 + PAIRS_RTIME_OFFSET;
  checkf(markers == 1 && seen_ts == expected, "WAIT on the third window, marker at ts %lld, expected %lld (F + %d)",
         (long long)seen_ts, (long long)expected, 4 + PAIRS_RTIME_OFFSET);
}

const struct scenario eqr_pair_scenarios[] = {
    {"collision_twins", build_collision_twins, finish_collision_twins},
    {"collision_chain", build_collision_chain, finish_collision_chain},
};

const int eqr_pair_scenario_count = (int)(sizeof eqr_pair_scenarios / sizeof eqr_pair_scenarios[0]);
