/* Eder-QRS windows opening next to a flush */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

/* Times are cycles after the TREF set by the START of each run */
#define OPENING_FLUSH_AT 48
#define OPENING_ANCHOR_T 6
#define OPENING_STALL_T 4000
#define OPENING_LATE_MARK 0xFF
#define OPENING_ORDER_MARK 0xFE
#define OPENING_ORDER_T 900
#define OPENING_SHORT 32
#define OPENING_KERNEL 64
#define OPENING_EARLIEST (-2)
#define OPENING_LATEST 4
#define OPENING_OFFSETS (OPENING_LATEST - OPENING_EARLIEST + 1)
#define OPENING_RUNS 255
#define OPENING_WINDOWS 3
#define OPENING_SETTLE 16
#define OPENING_LIMIT 20000

enum opening_flush { OPENING_LATE, OPENING_PROGRAM, OPENING_ORDER, OPENING_STOP };
enum opening_layout { LAYOUT_ALONE, LAYOUT_AHEAD, LAYOUT_BEHIND };

static const char *const opening_flush_names[] = {"LATE abort", "PROGRAM abort", "ORDER abort", "host stop"};
static const char *const opening_layout_names[] = {"alone in the queue", "with a second window queued",
                                                   "after an open window"};

/* Cable delays in whole cycles and samples */
struct opening_delay {
  int cycles;
  int samples;
};

static const struct opening_delay opening_delays[] = {{0, 0}, {0, 3}, {1, 2}, {2, 0}, {3, 1}};
#define OPENING_DELAYS ((int)(sizeof opening_delays / sizeof opening_delays[0]))

struct opening_window {
  int t;
  int offset;
  int length;
  int mask;
  int first;
  int kept;
  unsigned shot;
};

struct opening_run {
  int kind;
  int layout;
  int delay;
  int samples;
  int lead;
  int count;
  int target;
  int parity;
  int pc;
  struct opening_window window[OPENING_WINDOWS];
};

static struct opening_run opening_runs[OPENING_RUNS];
static int opening_run_count;
static unsigned opening_shots;
static int opening_aborts;
static int opening_lates;
static int opening_orders;
static int opening_records;

static int opening_popcount(int mask) {
  int count = 0;
  for (; mask; mask &= mask - 1) count++;
  return count;
}

static int opening_mask(int index) {
  static const int patterns[4] = {0xFF, 0x3C, 0xA5, 0x0F};
  int mask = patterns[index & 3] & all_tones(EQR_NUM_TONES);
  return mask ? mask : all_tones(EQR_NUM_TONES);
}

/* Calibration and kernels for short windows, then an empty run state */
static void opening_open(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, OPENING_SHORT, 0, 0, 1, 0};
  default_stim(tones, OPENING_SHORT);
  stim.delay_cycles = 1;
  stim.delay_samples = 0;
  stim.p_decay = 0.0;
  derive_calibration(&shape);
  note("loading calibration and kernels");
  write_front();
  for (int tone = 0; tone < tones; tone++) {
    write_tone_registers(tone);
    for (int index = 0; index < OPENING_KERNEL; index++)
      write_word(EQR_KERNEL(tone, index), kernel_word(&cal[tone], index));
  }
  opening_run_count = 0;
  opening_shots = 0;
  opening_aborts = 0;
  opening_lates = 0;
  opening_orders = 0;
  opening_records = 0;
}

/* Swap in a new cable delay with the datapath idle */
static void opening_set_delay(const struct opening_delay *delay) {
  static char line[OPENING_DELAYS][80];
  int index = (int)(delay - opening_delays);
  snprintf(line[index], sizeof line[index], "cable delay %d cycles and %d samples", delay->cycles, delay->samples);
  note(line[index]);
  write_reg(EQR_DELAY, (uint32_t)delay->cycles | (uint32_t)delay->samples << 8);
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(OPENING_SETTLE);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
}

static void opening_place(struct opening_window *window, const struct opening_run *run) {
  int64_t n0 = 4 * (int64_t)(window->t + run->delay) + window->offset + run->samples;
  window->first = (int)(n0 >> 2);
  window->kept = window->t <= OPENING_FLUSH_AT;
}

/* Lay out the target so that its first sample is lead cycles after the flush */
static void opening_plan(struct opening_run *run, int kind, int layout, const struct opening_delay *delay, int lead,
                         int offset) {
  memset(run, 0, sizeof *run);
  run->kind = kind;
  run->layout = layout;
  run->delay = delay->cycles;
  run->samples = delay->samples;
  run->lead = lead;
  run->parity = opening_run_count & 1;

  int carry = (offset + delay->samples) / 4;
  struct opening_window target = {0};
  target.t = OPENING_FLUSH_AT + lead - delay->cycles - carry;
  target.offset = offset;
  target.length = OPENING_SHORT + 8 * (opening_run_count & 1);
  target.mask = opening_mask(opening_run_count);

  /* Add the window before the target back to back, or the one after it */
  if (layout == LAYOUT_BEHIND) {
    struct opening_window *open = &run->window[run->count++];
    open->t = target.t - OPENING_SHORT;
    open->offset = offset;
    open->length = OPENING_SHORT;
    open->mask = opening_mask(opening_run_count + 1);
  }
  run->target = run->count;
  run->window[run->count++] = target;
  if (layout == LAYOUT_AHEAD) {
    struct opening_window *next = &run->window[run->count++];
    next->t = target.t + target.length;
    next->offset = offset;
    next->length = OPENING_SHORT;
    next->mask = opening_mask(opening_run_count + 2);
  }
  for (int index = 0; index < run->count; index++) {
    opening_place(&run->window[index], run);
    run->window[index].shot = opening_shots++ & 0xFFFF;
    opening_records += opening_popcount(run->window[index].mask);
  }
  if (run->window[run->target].first != OPENING_FLUSH_AT + lead) {
    fprintf(stderr, "opening: target layout misses its first sample\n");
    exit(1);
  }
}

/* Program and host operations of one run */
static void opening_execute(struct opening_run *run) {
  uint64_t words[8];
  int count = 0;
  int number = opening_run_count;

  words[count++] = ins_trig(BASE_TREF, OPENING_ANCHOR_T, MARKER_CHANNEL, number & 0xFF, 0);
  if (run->kind == OPENING_ORDER)
    words[count++] = ins_trig(BASE_TREF, OPENING_ORDER_T, MARKER_CHANNEL, OPENING_ORDER_MARK, 0);
  for (int index = 0; index < run->count; index++) {
    const struct opening_window *window = &run->window[index];
    words[count++] = ins_measure(BASE_TREF, (uint32_t)window->t, window->offset, index, window->mask, window->length);
  }
  if (run->kind == OPENING_STOP) {
    run->pc = count;
    words[count++] = ins_waituntil(OPENING_STALL_T);
  } else {
    words[count++] = ins_waituntil(OPENING_FLUSH_AT - 1);
    run->pc = count;
    if (run->kind == OPENING_LATE)
      words[count++] = ins_trig(BASE_TREF, 0, MARKER_CHANNEL, OPENING_LATE_MARK, 0);
    else if (run->kind == OPENING_ORDER)
      words[count++] = ins_trig(BASE_TREF, OPENING_ORDER_T, MARKER_CHANNEL, OPENING_ORDER_MARK, 0);
    else
      words[count++] = EQR_F_OP(15);
    opening_aborts++;
    opening_lates += run->kind == OPENING_LATE;
    opening_orders += run->kind == OPENING_ORDER;
  }
  words[count++] = ins_halt();

  static char line[OPENING_RUNS][160];
  const struct opening_window *target = &run->window[run->target];
  snprintf(line[number], sizeof line[number], "run %d: %s, first sample at flush %+d, readout at flush %+d, %s",
           number, opening_flush_names[run->kind], run->lead, target->t - OPENING_FLUSH_AT,
           opening_layout_names[run->layout]);
  note(line[number]);
  load_program(words, count);
  write_reg(EQR_START_PC, 0);
  write_reg(EQR_CTRL, EQR_CTRL_START);

  /* Flush at the planned cycle, then read STATUS on alternate access phases */
  int host = 0;
  if (run->kind == OPENING_STOP) {
    idle(OPENING_FLUSH_AT - 2);
    write_reg(EQR_CTRL, EQR_CTRL_STOP);
    host = OPENING_FLUSH_AT;
  }
  int reads_from = OPENING_FLUSH_AT + run->parity;
  if (reads_from > host) idle(reads_from - host);
  for (int read = 0; read < 3; read++) read_reg(EQR_STATUS);
  host = reads_from + 6;

  /* Expect busy only while a real window counts. Null windows have left by the fourth cycle after the flush. */
  int busy = 0;
  for (int index = 0; index < run->count; index++) busy |= run->window[index].kept;
  if (OPENING_FLUSH_AT + 7 > host) idle(OPENING_FLUSH_AT + 7 - host);
  expect_reg(EQR_STATUS, busy ? EQR_STATUS_BUSY : 0, EQR_STATUS_BUSY);

  uint32_t state = run->kind == OPENING_STOP ? EQR_STATE_STOPPED : EQR_STATE_ABORTED;
  uint32_t cause = run->kind == OPENING_LATE      ? EQR_ABORT_LATE
                   : run->kind == OPENING_PROGRAM ? EQR_ABORT_PROGRAM
                   : run->kind == OPENING_ORDER   ? EQR_ABORT_ORDER
                                                  : EQR_ABORT_NONE;
  wait_halt(OPENING_LIMIT, state);
  expect_reg(EQR_STATUS, state | cause << EQR_STATUS_CAUSE_SHIFT | (uint32_t)run->pc << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                 EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
  drain(OPENING_LIMIT);
  opening_run_count++;
}

static void opening_sweep(int kind, const struct opening_delay *delay, int offset_count) {
  static const int offsets[2] = {0, 3};
  opening_set_delay(delay);
  for (int lead = OPENING_EARLIEST; lead <= OPENING_LATEST; lead++) {
    for (int layout = LAYOUT_ALONE; layout <= LAYOUT_BEHIND; layout++) {
      for (int item = 0; item < offset_count; item++) {
        if (opening_run_count >= OPENING_RUNS) {
          fprintf(stderr, "opening: too many runs\n");
          exit(1);
        }
        struct opening_run *run = &opening_runs[opening_run_count];
        opening_plan(run, kind, layout, delay, lead, offsets[item]);
        opening_execute(run);
      }
    }
  }
}

static void opening_close(void) {
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), (uint32_t)opening_aborts, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_LATE), (uint32_t)opening_lates, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ORDER), (uint32_t)opening_orders, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_COLLISION), 0, 0xFFFFFFFFu);
  read_reg(EQR_ERR(EQR_ERR_OUTLIER));
  read_reg(EQR_ERR(EQR_ERR_GUARD));
  expect_reg(EQR_NEXT_SHOT, opening_shots & 0xFFFFu, 0xFFFFFFFFu);
  expected_records = opening_records;
}

static void build_window_flush_first_abort(void) {
  opening_open();
  for (int index = 0; index < OPENING_DELAYS; index++) opening_sweep(OPENING_LATE, &opening_delays[index], 2);

  /* Repeat the zero delay with the other aborts, where the offset moves only the lane */
  opening_sweep(OPENING_PROGRAM, &opening_delays[0], 1);
  opening_sweep(OPENING_ORDER, &opening_delays[0], 1);
  opening_close();
}

static void build_window_flush_first_stop(void) {
  opening_open();
  for (int index = 0; index < OPENING_DELAYS; index++) opening_sweep(OPENING_STOP, &opening_delays[index], 2);
  opening_close();
}

/* Check the records of one window against the outcome the specification gives it */
static int opening_records_match(int number, const struct opening_window *window) {
  const struct seen_record *list[EQR_STIM_TONES];
  int count = records_of_shot(window->shot, list, EQR_STIM_TONES);
  int want = opening_popcount(window->mask);
  if (count != want) {
    checkf(0, "run %d: shot %u has %d records, expected %d", number, window->shot, count, want);
    return 0;
  }
  const unsigned nulls = EQR_FLAG_COLLISION | EQR_FLAG_ABORTED | EQR_FLAG_TIMEBASE;
  for (int index = 0; index < count; index++) {
    uint64_t beat0 = list[index]->beat0;
    unsigned flags = REC_FLAGS(beat0);
    int tone = REC_TONE(beat0);
    int good = (window->mask >> tone) & 1;
    if (window->kept)
      good = good && (flags & nulls) == 0 && REC_CYCLE(beat0) == window->length - 1;
    else
      good = good && flags == EQR_FLAG_ABORTED && REC_STATE(beat0) == STATE_NONE && REC_CONF(beat0) == 0 &&
             REC_CYCLE(beat0) == 0 && list[index]->beat1 == 0;
    if (!good) {
      checkf(0, "run %d: shot %u tone %d is not %s: flags 0x%03x, cycle %d, first sample at flush %+d", number,
             window->shot, tone, window->kept ? "real" : "ABORTED", flags, REC_CYCLE(beat0),
             window->first - OPENING_FLUSH_AT);
      return 0;
    }
  }
  return 1;
}

/* Anchor marker of a run, which fixes its TREF on the timestamp */
static int64_t opening_anchor(int number) {
  int64_t found = -1;
  int seen = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel != MARKER_CHANNEL || entry->waveform != (number & 0xFF)) continue;
    found = entry->ts;
    seen++;
  }
  return seen == 1 ? found : -1;
}

static int opening_readout_at(int64_t ts) {
  int count = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    count += entry->channel == READOUT_CHANNEL && entry->ts == ts;
  }
  return count;
}

static void finish_window_flush_first(void) {
  int kept[OPENING_OFFSETS] = {0};
  int discarded[OPENING_OFFSETS] = {0};
  int expected_readouts = 0;
  int failed_runs = 0;

  for (int number = 0; number < opening_run_count; number++) {
    const struct opening_run *run = &opening_runs[number];
    int good = 1;
    for (int index = 0; index < run->count; index++) good &= opening_records_match(number, &run->window[index]);

    /* Check every kept readout trigger on its cycle */
    int64_t anchor = opening_anchor(number);
    if (anchor < 0) {
      checkf(0, "run %d: no single anchor marker", number);
      good = 0;
    } else {
      int64_t tref = anchor - OPENING_ANCHOR_T;
      for (int index = 0; index < run->count; index++) {
        const struct opening_window *window = &run->window[index];
        int seen = opening_readout_at(tref + window->t);
        expected_readouts += window->kept;
        if (seen != window->kept) {
          checkf(0, "run %d: %d readout triggers at flush %+d, expected %d", number, seen,
                 window->t - OPENING_FLUSH_AT, window->kept);
          good = 0;
        }
      }
    }
    failed_runs += !good;

    const struct opening_window *target = &run->window[run->target];
    if (target->kept)
      kept[run->lead - OPENING_EARLIEST]++;
    else
      discarded[run->lead - OPENING_EARLIEST]++;
  }

  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == expected_readouts, "%d readout triggers left, expected %d", readouts, expected_readouts);
  for (int lead = OPENING_EARLIEST; lead <= OPENING_LATEST; lead++)
    report("first sample at flush %+d: %d targets kept, %d discarded", lead, kept[lead - OPENING_EARLIEST],
           discarded[lead - OPENING_EARLIEST]);
  report("%d runs, %d with records or readout triggers other than the specification gives", opening_run_count,
         failed_runs);
}

const struct scenario eqr_opening_scenarios[] = {
    {"window_flush_first_abort", build_window_flush_first_abort, finish_window_flush_first},
    {"window_flush_first_stop", build_window_flush_first_stop, finish_window_flush_first},
};

const int eqr_opening_scenario_count = (int)(sizeof eqr_opening_scenarios / sizeof eqr_opening_scenarios[0]);
