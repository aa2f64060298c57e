/* Eder-QRS window race scenarios */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define SHOT_RECORDS 8
#define FILLER_REG 7
#define ORDER_MARK 0x33

static int scenario_tones;
static int scenario_length;

/* Load the calibration and only the kernel entries the windows use */
static void load_calibration(const struct profile *shape) {
  derive_calibration(shape);
  note("loading calibration and kernels");
  write_front();
  for (int tone = 0; tone < shape->tones; tone++) {
    write_tone_registers(tone);
    for (int index = 0; index < shape->length; index++)
      write_word(EQR_KERNEL(tone, index), kernel_word(&cal[tone], index));
  }
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

static void start_program(void) {
  write_reg(EQR_START_PC, 0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
}

static void expect_counter(int index, uint32_t value) { expect_reg(EQR_ERR(index), value, 0xFFFFFFFFu); }

/* First sample of a window from its readout trigger */
static int64_t first_sample(int64_t trigger_ts, int offset) {
  return 4 * (trigger_ts + stim.delay_cycles) + offset + stim.delay_samples;
}

static void check_record_order(int shots, int tones) {
  int expected = shots * tones;
  checkf(seen_record_count() == expected, "%d records, expected %d", seen_record_count(), expected);
  for (int index = 0; index < seen_record_count() && index < expected; index++) {
    uint64_t beat0 = seen_record_at(index)->beat0;
    unsigned want_shot = (unsigned)(index / tones);
    int want_tone = index % tones;
    if (REC_SHOT(beat0) != want_shot || REC_TONE(beat0) != want_tone) {
      checkf(0, "record %d is shot %u tone %d, expected shot %u tone %d", index, REC_SHOT(beat0), REC_TONE(beat0),
             want_shot, want_tone);
      return;
    }
  }
}

static void check_null_shot(unsigned shot, unsigned cause, int tones) {
  const struct seen_record *list[SHOT_RECORDS];
  int count = records_of_shot(shot, list, SHOT_RECORDS);
  checkf(count == tones, "shot %u has %d records, expected %d", shot, count, tones);
  for (int index = 0; index < count && index < SHOT_RECORDS; index++) {
    uint64_t beat0 = list[index]->beat0;
    int null = REC_STATE(beat0) == STATE_NONE && REC_CONF(beat0) == 0 && REC_FLAGS(beat0) == cause &&
               REC_CYCLE(beat0) == 0 && list[index]->beat1 == 0;
    checkf(null, "shot %u tone %d is a null record with flags 0x%03x (header 0x%016llx)", shot, REC_TONE(beat0),
           cause, (unsigned long long)beat0);
  }
}

/* A window that ran to its full length without a null or feedline flag */
static void check_clean_shot(unsigned shot, int tones, int length) {
  const unsigned forbidden = EQR_FLAG_COLLISION | EQR_FLAG_ABORTED | EQR_FLAG_TIMEBASE | EQR_FLAG_GAP |
                             EQR_FLAG_OVERRANGE;
  const struct seen_record *list[SHOT_RECORDS];
  int count = records_of_shot(shot, list, SHOT_RECORDS);
  checkf(count == tones, "shot %u has %d records, expected %d", shot, count, tones);
  for (int index = 0; index < count && index < SHOT_RECORDS; index++) {
    uint64_t beat0 = list[index]->beat0;
    checkf((REC_FLAGS(beat0) & forbidden) == 0 && REC_CYCLE(beat0) == length - 1 && list[index]->beat1 != 0,
           "shot %u tone %d ran clean to cycle %d: flags 0x%03x, cycle %d", shot, REC_TONE(beat0), length - 1,
           REC_FLAGS(beat0), REC_CYCLE(beat0));
  }
}

/* Compare clean states with the feedline's own draw */
static void check_truth(unsigned shot, int stim_index, int tones) {
  const struct eqr_stim_shot *played = eqr_stim_shot_at(stim_index);
  const struct seen_record *list[SHOT_RECORDS];
  int count = records_of_shot(shot, list, SHOT_RECORDS);
  if (!played) {
    checkf(0, "feedline shot %d was never played", stim_index);
    return;
  }
  for (int index = 0; index < count && index < SHOT_RECORDS; index++) {
    uint64_t beat0 = list[index]->beat0;
    int tone = REC_TONE(beat0);
    int truth = played->state[tone];
    if (REC_FLAGS(beat0) & EQR_FLAG_ERRORS) continue;
    if (truth == 2 || ((played->decayed >> tone) & 1)) continue;
    checkf(REC_STATE(beat0) == truth, "shot %u tone %d state %d, feedline drew %d", shot, tone, REC_STATE(beat0),
           truth);
  }
}

static const struct eqr_stim_trigger_seen *readout_trigger(int occurrence) {
  int seen = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel != READOUT_CHANNEL) continue;
    if (seen++ == occurrence) return entry;
  }
  return 0;
}

/* Back-to-back windows on every lane */
#define PACKED_LENGTH 32

struct packed_window {
  int time;
  int offset;
};

/* With one sample of cable delay, offset o puts the first sample on lane (o + 1) mod 4 */
static const struct packed_window packed[] = {
    {0, 0},   {32, 0},  {64, 0},  {96, 1},  {128, 1}, {160, 2},
    {192, 2}, {224, 3}, {257, 1}, {289, 3}, {322, 0},
};

#define PACKED_COUNT ((int)(sizeof packed / sizeof packed[0]))

static void build_back_to_back_offsets(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, PACKED_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.delay_samples = 1;
  stim.p_decay = 0.0;
  load_calibration(&shape);

  uint64_t program[PACKED_COUNT + 4];
  int count = 0;
  program[count++] = ins_setref(BASE_NOW, 40);
  for (int index = 0; index < PACKED_COUNT; index++)
    program[count++] = ins_measure(BASE_TREF, (uint32_t)packed[index].time, packed[index].offset, 0, mask,
                                   PACKED_LENGTH);
  program[count++] = ins_waituntil(packed[PACKED_COUNT - 1].time + PACKED_LENGTH + 40);
  program[count++] = ins_halt();
  load_program(program, count);

  note("eleven 32-cycle windows on lanes 1, 2, 3 and 0, back to back and with gaps of one and two samples");
  start_program();
  idle(4);
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_counter(EQR_ERR_COLLISION, 0);
  expect_counter(EQR_ERR_ABORTED, 0);
  scenario_tones = tones;
  scenario_length = PACKED_LENGTH;
  expected_records = PACKED_COUNT * tones;
}

static void finish_back_to_back_offsets(void) {
  check_record_order(PACKED_COUNT, scenario_tones);
  for (int shot = 0; shot < PACKED_COUNT; shot++) {
    check_clean_shot((unsigned)shot, scenario_tones, scenario_length);
    check_truth((unsigned)shot, shot, scenario_tones);
  }

  /* Window placement from the readout triggers that left */
  const struct eqr_stim_trigger_seen *first = readout_trigger(0);
  if (!first) {
    checkf(0, "no readout trigger left");
    return;
  }
  int64_t origin = first->ts - packed[0].time;
  int64_t previous_end = -1;
  for (int shot = 0; shot < PACKED_COUNT; shot++) {
    const struct eqr_stim_trigger_seen *entry = readout_trigger(shot);
    if (!entry) {
      checkf(0, "readout trigger %d never left", shot);
      return;
    }
    checkf(entry->ts == origin + packed[shot].time && entry->offset == packed[shot].offset,
           "readout %d at %lld offset %d, expected %lld offset %d", shot, (long long)entry->ts, entry->offset,
           (long long)(origin + packed[shot].time), packed[shot].offset);
    int64_t start = first_sample(entry->ts, entry->offset);
    if (previous_end >= 0)
      report("window %d starts on lane %d after a gap of %lld samples", shot, (int)(start % 4),
             (long long)(start - previous_end - 1));
    previous_end = start + 4 * PACKED_LENGTH - 1;
  }
}

/* Later window armed as an earlier readout trigger leaves, then an ORDER abort */
#define ARMING_LENGTH 64
#define ARMING_FIRST 40
#define ARMING_LATER (ARMING_FIRST + 150)

struct arming_run {
  int arm;
  int lag;
};

/* Arm cycle relative to the first trigger's cycle, and abort cycles after the arm */
static const struct arming_run arming_runs[] = {{0, 1}, {0, 2}, {-1, 2}, {1, 1}};

#define ARMING_RUNS ((int)(sizeof arming_runs / sizeof arming_runs[0]))

static int arming_abort_pc[ARMING_RUNS];

/* The first instruction executes at TREF + 2 and WAITUNTIL releases the next one a cycle after its time */
static int arming_program(const struct arming_run *run, int tones) {
  int mask = all_tones(tones);
  uint64_t program[8];
  int count = 0;
  program[count++] = ins_measure(BASE_TREF, ARMING_FIRST, 0, 0, mask, ARMING_LENGTH);
  program[count++] = ins_waituntil((uint32_t)(ARMING_FIRST + run->arm - 1));
  program[count++] = ins_measure(BASE_TREF, ARMING_LATER, 0, 1, mask, ARMING_LENGTH);
  for (int filler = 1; filler < run->lag; filler++) program[count++] = ins_set(FILLER_REG, 0);
  int abort_pc = count;
  program[count++] = ins_trig(BASE_TREF, ARMING_LATER, MARKER_CHANNEL, ORDER_MARK, 0);
  program[count++] = ins_halt();
  load_program(program, count);
  return abort_pc;
}

static void build_abort_while_arming(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, ARMING_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  load_calibration(&shape);

  static const char *titles[ARMING_RUNS] = {
      "second MEASURE arms as the first readout leaves, ORDER abort one cycle later",
      "second MEASURE arms as the first readout leaves, ORDER abort two cycles later",
      "second MEASURE arms one cycle before the first readout leaves",
      "second MEASURE arms one cycle after the first readout left",
  };
  for (int run = 0; run < ARMING_RUNS; run++) {
    note(titles[run]);
    arming_abort_pc[run] = arming_program(&arming_runs[run], tones);
    start_program();
    idle(4);
    wait_halt(20000, EQR_STATE_ABORTED);
    expect_reg(EQR_STATUS,
               EQR_STATE_ABORTED | EQR_ABORT_ORDER << EQR_STATUS_CAUSE_SHIFT |
                   (uint32_t)arming_abort_pc[run] << EQR_STATUS_PC_SHIFT,
               EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                   EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
    drain(20000);
  }
  expect_counter(EQR_ERR_ORDER, ARMING_RUNS);
  expect_counter(EQR_ERR_ABORTED, ARMING_RUNS);
  expect_counter(EQR_ERR_COLLISION, 0);
  expect_reg(EQR_NEXT_SHOT, 2 * ARMING_RUNS, 0xFFFFFFFFu);
  scenario_tones = tones;
  scenario_length = ARMING_LENGTH;
  expected_records = 2 * ARMING_RUNS * tones;
}

static void finish_abort_while_arming(void) {
  check_record_order(2 * ARMING_RUNS, scenario_tones);
  for (int run = 0; run < ARMING_RUNS; run++) {
    unsigned earlier = (unsigned)(2 * run);
    check_clean_shot(earlier, scenario_tones, scenario_length);
    check_truth(earlier, run, scenario_tones);
    check_null_shot(earlier + 1, EQR_FLAG_ABORTED, scenario_tones);
  }
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == ARMING_RUNS, "%d readout triggers left, expected %d", readouts, ARMING_RUNS);
  checkf(seen_triggers_on(MARKER_CHANNEL, -1, 0) == 0, "the rejected trigger never leaves");
}

/* Jump while halted, then a window over the old end */
#define HALTED_LENGTH 64
#define HALTED_BASE 0x20000000u
#define HALTED_FIRST 40
#define HALTED_SECOND 60

/* The START write completes 5 cycles after the jump, so TREF is the jump's timestamp plus 6 */
#define HALTED_TREF_LAG 6

static int halted_meet_time;
static int halted_meet_offset;

static void jump_and_start(uint32_t ts) {
  write_reg(EQR_START_PC, 0);
  jump_timebase(ts);
  idle(4);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(4);
}

static void build_jump_while_halted(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, HALTED_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  load_calibration(&shape);

  /* Place the next window's first sample on the last sample of the first window */
  int last = 4 * (HALTED_FIRST + stim.delay_cycles) + stim.delay_samples + 4 * HALTED_LENGTH - 1;
  int meet = last - stim.delay_samples - 4 * stim.delay_cycles;
  halted_meet_time = meet / 4;
  halted_meet_offset = meet % 4;

  note("one window after a jump to a known timestamp");
  uint64_t first[] = {
      ins_measure(BASE_TREF, HALTED_FIRST, 0, 0, mask, HALTED_LENGTH),
      ins_waituntil(HALTED_FIRST + HALTED_LENGTH + 40),
      ins_halt(),
  };
  load_program(first, (int)(sizeof first / sizeof first[0]));
  jump_and_start(HALTED_BASE);
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_BUSY);

  note("jump back while idle, next window starts on the old window's last sample");
  uint64_t second[] = {
      ins_measure(BASE_TREF, (uint32_t)halted_meet_time, halted_meet_offset, 0, mask, HALTED_LENGTH),
      ins_waituntil((uint32_t)halted_meet_time + HALTED_LENGTH + 40),
      ins_halt(),
  };
  load_program(second, (int)(sizeof second / sizeof second[0]));
  jump_and_start(HALTED_BASE);
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_BUSY);

  note("jump back again, a window over both old ones, then a real collision");
  uint64_t third[] = {
      ins_measure(BASE_TREF, HALTED_FIRST, 0, 0, mask, HALTED_LENGTH),
      ins_measure(BASE_TREF, HALTED_SECOND, 0, 1, mask, HALTED_LENGTH),
      ins_waituntil(HALTED_FIRST + HALTED_LENGTH + 40),
      ins_halt(),
  };
  load_program(third, (int)(sizeof third / sizeof third[0]));
  jump_and_start(HALTED_BASE);
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_counter(EQR_ERR_COLLISION, 1);
  expect_counter(EQR_ERR_TIMEBASE, 3);
  expect_counter(EQR_ERR_ABORTED, 0);
  scenario_tones = tones;
  scenario_length = HALTED_LENGTH;
  expected_records = 4 * tones;
}

static void finish_jump_while_halted(void) {
  check_record_order(4, scenario_tones);
  for (unsigned shot = 0; shot < 3; shot++) check_clean_shot(shot, scenario_tones, scenario_length);
  check_null_shot(3, EQR_FLAG_COLLISION, scenario_tones);

  /* The colliding readout still leaves and its response overlaps shot 2, so only shots 0 and 1 have a truth */
  check_truth(0, 0, scenario_tones);
  check_truth(1, 1, scenario_tones);

  /* Readout times on the timebase the jumps set */
  static const int64_t lags[3] = {HALTED_FIRST, -1, HALTED_FIRST};
  int64_t starts[3];
  for (int shot = 0; shot < 3; shot++) {
    const struct eqr_stim_trigger_seen *entry = readout_trigger(shot);
    if (!entry) {
      checkf(0, "readout trigger %d never left", shot);
      return;
    }
    int64_t lag = lags[shot] >= 0 ? lags[shot] : halted_meet_time;
    int offset = shot == 1 ? halted_meet_offset : 0;
    int64_t want = (int64_t)HALTED_BASE + HALTED_TREF_LAG + lag;
    checkf(entry->ts == want && entry->offset == offset, "readout %d at 0x%llx offset %d, expected 0x%llx offset %d",
           shot, (unsigned long long)entry->ts, entry->offset, (unsigned long long)want, offset);
    starts[shot] = first_sample(entry->ts, entry->offset);
  }
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == 4, "%d readout triggers left, expected 4", readouts);
  int64_t first_last = starts[0] + 4 * scenario_length - 1;
  checkf(starts[1] == first_last, "second window starts on sample 0x%llx, the first window's last is 0x%llx",
         (unsigned long long)starts[1], (unsigned long long)first_last);
  checkf(starts[2] < starts[1], "third window starts before the second window");
}

/* MEASURE in the cycle of a timebase jump, and one and two cycles after it */
#define JUMP_LENGTH 64
#define JUMP_LEAD 20
#define JUMP_READOUT 200
#define JUMP_TARGET 0x00100000u

static int jump_runs;

/* The jump lands JUMP_LEAD cycles after TREF, and instruction k executes at TREF + 2 + k */
static void jump_program(int after, int tones) {
  int mask = all_tones(tones);
  uint64_t program[JUMP_LEAD + 4];
  int count = 0;
  for (int filler = 0; filler < JUMP_LEAD - 2 + after; filler++) program[count++] = ins_set(FILLER_REG, 0);
  program[count++] = ins_measure(BASE_TREF, JUMP_READOUT, 0, 0, mask, JUMP_LENGTH);
  program[count++] = ins_waituntil(JUMP_READOUT + JUMP_LENGTH + 40);
  program[count++] = ins_halt();
  load_program(program, count);
}

static void build_measure_at_jump(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, JUMP_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  load_calibration(&shape);

  static const char *titles[3] = {
      "MEASURE in the cycle of a backward jump",
      "MEASURE one cycle after a backward jump",
      "MEASURE two cycles after a backward jump",
  };
  jump_runs = 3;
  for (int after = 0; after < jump_runs; after++) {
    note(titles[after]);
    jump_program(after, tones);
    start_program();
    idle(JUMP_LEAD);
    jump_timebase(JUMP_TARGET);
    idle(20);
    wait_halt(20000, EQR_STATE_ABORTED);
    expect_state(EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE);
    expect_counter(EQR_ERR_TIMEBASE, (uint32_t)after + 1);
    expect_counter(EQR_ERR_ABORTED, (uint32_t)after + 1);
    expect_reg(EQR_NEXT_SHOT, (uint32_t)after + 1, 0xFFFFFFFFu);
    drain(20000);
  }
  expect_counter(EQR_ERR_LATE, 0);
  expect_counter(EQR_ERR_COLLISION, 0);
  scenario_tones = tones;
  expected_records = jump_runs * tones;
}

static void finish_measure_at_jump(void) {
  check_record_order(jump_runs, scenario_tones);
  for (unsigned shot = 0; shot < (unsigned)jump_runs; shot++) check_null_shot(shot, EQR_FLAG_TIMEBASE, scenario_tones);
  checkf(seen_trigger_count() == 0, "no trigger leaves (%d seen)", seen_trigger_count());
}

/* A new window over the range of a window that an abort or a stop retired */
#define RETIRED_LENGTH 64
#define RETIRED_FIRST 40
#define RETIRED_LATER 150
#define RETIRED_NEXT 90
#define RETIRED_HOLD 50
#define RETIRED_RUNS 2

static void build_aborted_end_forgotten(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, RETIRED_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  load_calibration(&shape);

  uint64_t ordered[] = {
      ins_measure(BASE_TREF, RETIRED_FIRST, 0, 0, mask, RETIRED_LENGTH),
      ins_measure(BASE_TREF, RETIRED_LATER, 0, 1, mask, RETIRED_LENGTH),
      ins_waituntil(RETIRED_FIRST + 5),
      ins_trig(BASE_TREF, RETIRED_LATER, MARKER_CHANNEL, ORDER_MARK, 0),
      ins_halt(),
  };
  uint64_t stopped[] = {
      ins_measure(BASE_TREF, RETIRED_FIRST, 0, 0, mask, RETIRED_LENGTH),
      ins_measure(BASE_TREF, RETIRED_LATER, 0, 1, mask, RETIRED_LENGTH),
      ins_waituntil(RETIRED_LATER + RETIRED_LENGTH + 40),
      ins_halt(),
  };
  uint64_t next[] = {
      ins_measure(BASE_TREF, RETIRED_NEXT, 0, 0, mask, RETIRED_LENGTH),
      ins_waituntil(RETIRED_NEXT + RETIRED_LENGTH + 40),
      ins_halt(),
  };

  /* Abort or stop after the first readout left, so only the later window is retired */
  note("ORDER abort retires the later window, a new run places a window over its range");
  load_program(ordered, (int)(sizeof ordered / sizeof ordered[0]));
  start_program();
  idle(RETIRED_HOLD);
  expect_state(EQR_STATE_ABORTED, EQR_ABORT_ORDER);
  load_program(next, (int)(sizeof next / sizeof next[0]));
  start_program();
  idle(4);
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);

  note("host stop retires the later window, a new run places a window over its range");
  load_program(stopped, (int)(sizeof stopped / sizeof stopped[0]));
  start_program();
  idle(RETIRED_HOLD);
  write_reg(EQR_CTRL, EQR_CTRL_STOP);
  idle(4);
  expect_reg(EQR_STATUS, EQR_STATE_STOPPED, EQR_STATUS_STATE_MASK);
  load_program(next, (int)(sizeof next / sizeof next[0]));
  start_program();
  idle(4);
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_counter(EQR_ERR_COLLISION, 0);
  expect_counter(EQR_ERR_ORDER, 1);
  scenario_tones = tones;
  scenario_length = RETIRED_LENGTH;
  expected_records = 3 * RETIRED_RUNS * tones;
}

static void finish_aborted_end_forgotten(void) {
  check_record_order(3 * RETIRED_RUNS, scenario_tones);
  for (int run = 0; run < RETIRED_RUNS; run++) {
    unsigned first = (unsigned)(3 * run);
    check_clean_shot(first, scenario_tones, scenario_length);
    check_null_shot(first + 1, EQR_FLAG_ABORTED, scenario_tones);
    check_clean_shot(first + 2, scenario_tones, scenario_length);
    check_truth(first, 2 * run, scenario_tones);
    check_truth(first + 2, 2 * run + 1, scenario_tones);

    /* The new window must lie after the first window and inside the retired one */
    const struct eqr_stim_trigger_seen *earlier = readout_trigger(2 * run);
    const struct eqr_stim_trigger_seen *later = readout_trigger(2 * run + 1);
    if (!earlier || !later) {
      checkf(0, "run %d: readout triggers missing", run);
      continue;
    }
    int64_t earlier_last = first_sample(earlier->ts, 0) + 4 * scenario_length - 1;
    int64_t retired_first = first_sample(earlier->ts - RETIRED_FIRST + RETIRED_LATER, 0);
    int64_t retired_last = retired_first + 4 * scenario_length - 1;
    int64_t start = first_sample(later->ts, later->offset);
    checkf(start > earlier_last && start >= retired_first && start <= retired_last,
           "run %d: new window starts on sample %lld, after %lld and within %lld to %lld", run, (long long)start,
           (long long)earlier_last, (long long)retired_first, (long long)retired_last);
  }
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == 2 * RETIRED_RUNS, "%d readout triggers left, expected %d", readouts, 2 * RETIRED_RUNS);
}

const struct scenario eqr_race_scenarios[] = {
    {"back_to_back_offsets", build_back_to_back_offsets, finish_back_to_back_offsets},
    {"abort_while_arming", build_abort_while_arming, finish_abort_while_arming},
    {"jump_while_halted", build_jump_while_halted, finish_jump_while_halted},
    {"measure_at_jump", build_measure_at_jump, finish_measure_at_jump},
    {"aborted_end_forgotten", build_aborted_end_forgotten, finish_aborted_end_forgotten},
};

const int eqr_race_scenario_count = (int)(sizeof eqr_race_scenarios / sizeof eqr_race_scenarios[0]);
